// Interleave ways and granularities

task automatic test_interleave_sweep();
  int unsigned     legal[8] = '{1, 2, 3, 4, 6, 8, 12, 16};
  int unsigned     ways_list[$];
  int unsigned     regions;

  foreach (legal[i]) if (legal[i] <= NUM_MEDIA) ways_list.push_back(legal[i]);
  regions = (ways_list.size() > 7) ? ways_list.size() : 7;
  if (regions > NUM_DECODERS) regions = NUM_DECODERS;
  media_all(1, 40, 10, 1'b1);
  bring_up();

  // One decoder per shape
  for (int d = 0; d < int'(regions); d++) begin
    int unsigned     ways = ways_list[d % ways_list.size()];
    int unsigned     gran = 256 << (d % 7);
    longint unsigned base = 64'h1_0000_0000 + longint'(d) * 64'h1000_0000;
    setup_region(0, d, base, ways, gran, d % NUM_MEDIA, longint'(d) << EXTENT_SHIFT, 1);
    $display("[%0d] decoder %0d: %0d ways at %0d B, HPA 0x%0x", cycle, d, ways, gran, base);
  end

  // Both ends of every window
  for (int d = 0; d < int'(regions); d++) begin
    longint unsigned gran = dec_info[0][d].gran;
    longint unsigned base = dec_info[0][d].hpa_base;
    longint unsigned chunks = dec_info[0][d].size / gran;
    for (longint unsigned c = 0; c < 3 && c < chunks; c++) begin
      longint unsigned low = base + c * gran;
      longint unsigned high = base + (chunks - 1 - c) * gran;
      check_mapping(0, hpa_line_t'(low >> LineOffsetW));
      check_mapping(0, hpa_line_t'((low + gran - 64) >> LineOffsetW));
      check_mapping(0, hpa_line_t'(high >> LineOffsetW));
      check_mapping(0, hpa_line_t'((high + gran - 64) >> LineOffsetW));
    end
    $display("[%0d] decoder %0d: chunk ends mapped and read back", cycle, d);
  end
  hosts_wait_idle();
  $display("[%0d] interleave_sweep done", cycle);
endtask
