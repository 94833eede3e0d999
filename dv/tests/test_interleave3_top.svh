// 3-way interleave at the top

// Check one write's AW
task automatic check_mapping(int h, hpa_line_t addr);
  longint unsigned  aw_before[MaxMedia];
  int               port;
  longint unsigned  local_addr;
  int               seen_port = -1;
  void'(decode_hpa(h, longint'(addr) << LineOffsetW, port, local_addr));
  for (int m = 0; m < int'(NUM_MEDIA); m++) aw_before[m] = medias[m].aw_count;
  shadow_full_write(h, addr, random_line());
  for (int m = 0; m < int'(NUM_MEDIA); m++) begin
    if (medias[m].aw_count != aw_before[m]) seen_port = m;
  end
  if (seen_port != port ||
      (seen_port >= 0 && medias[seen_port].last_aw_line != longint'(local_addr >> LineOffsetW)))
  begin
    tb_fail($sformatf("host %0d: HPA 0x%0x expected at port %0d local 0x%0x, written at port %0d local 0x%0x",
                      h, longint'(addr) << LineOffsetW, port, local_addr, seen_port,
                      (seen_port >= 0) ? medias[seen_port].last_aw_line << LineOffsetW : 0));
  end
  check_read(h, addr);
endtask

task automatic test_interleave3_top();
  int unsigned     grans[4] = '{256, 1024, 4096, 16384};
  int unsigned     epp = 2;
  int unsigned     users = (NUM_HOSTS > 1) ? 2 : 1;
  longint unsigned size = 3 * longint'(epp) * EXTENT_BYTES;
  longint unsigned top = 64'h10_0000_0000_0000;

  if (NUM_MEDIA < 3) begin
    tb_fail("the 3-way interleave needs at least 3 media ports");
    return;
  end
  media_all(1, 40, 10, 1'b1);
  bring_up();

  // Map the top of HPA
  for (int h = 0; h < int'(users); h++) begin
    int unsigned     gran = grans[$urandom_range(0, 3)];
    int unsigned     first = $urandom_range(0, NUM_MEDIA - 1);
    longint unsigned dpa_base = longint'(MEDIA_EXTENTS - epp * (h + 1)) << EXTENT_SHIFT;
    setup_region(h, 0, top - size, 3, gran, first, dpa_base, epp);
    $display("[%0d] host %0d: 3-way at %0d B, HPA 0x%0x to the top, ports %0d %0d %0d", cycle,
             h, gran, top - size, dec_info[h][0].targets[0], dec_info[h][0].targets[1],
             dec_info[h][0].targets[2]);

    // Middle window with a hole
    setup_region(h, 1, 64'h1_0000_0000, 3, gran, (first + 1) % NUM_MEDIA,
                 longint'(MEDIA_EXTENTS - epp * (h + 1) - epp * users) << EXTENT_SHIFT, epp);
  end

  // Check the chunk ends
  for (int h = 0; h < int'(users); h++) begin
    for (int d = 0; d < 2; d++) begin
      longint unsigned gran = dec_info[h][d].gran;
      longint unsigned base = dec_info[h][d].hpa_base;
      longint unsigned chunks = size / gran;
      for (longint unsigned c = 0; c < 6; c++) begin
        longint unsigned low = base + c * gran;
        longint unsigned high = base + (chunks - 1 - c) * gran;
        check_mapping(h, hpa_line_t'(low >> LineOffsetW));
        check_mapping(h, hpa_line_t'((low + gran - 64) >> LineOffsetW));
        check_mapping(h, hpa_line_t'(high >> LineOffsetW));
        check_mapping(h, hpa_line_t'((high + gran - 64) >> LineOffsetW));
      end
    end
  end
  $display("[%0d] mapping of window ends checked", cycle);

  // Every line of the top chunks
  for (int h = 0; h < int'(users); h++) begin
    longint unsigned gran = dec_info[h][0].gran;
    longint unsigned first_line = (top - 6 * gran) >> LineOffsetW;
    longint unsigned lines = (6 * gran) >> LineOffsetW;
    int              tag;
    if (lines > 768) begin
      first_line = (top >> LineOffsetW) - 768;
      lines = 768;
    end
    for (longint unsigned i = 0; i < lines; i++) begin
      logic [DataW-1:0] data = random_line();
      host_write(h, hpa_line_t'(first_line + i), data, tag);
      shadow_write(h, hpa_line_t'(first_line + i), data, '1);
    end
    hosts_wait_idle();
    for (longint unsigned i = 0; i < lines; i++) begin
      host_read(h, hpa_line_t'(first_line + i), META_NC, tag);
    end
    hosts_wait_idle();
    for (longint unsigned i = 0; i < lines; i += 37) check_read(h, hpa_line_t'(first_line + i));
    check_read(h, hpa_line_t'((top >> LineOffsetW) - 1));
  end
  $display("[%0d] top lines written and read", cycle);

  // Misses around the windows
  for (int h = 0; h < int'(users); h++) begin
    logic [DataW-1:0] data;
    bit               poison;
    host_read_wait(h, hpa_line_t'((64'h1_0000_0000 + size) >> LineOffsetW), META_NC, data,
                   poison);
    tb_check(poison && data === '0, "read past the middle window not a decode miss");
    host_read_wait(h, hpa_line_t'(((top - size) >> LineOffsetW) - 1), META_NC, data, poison);
    tb_check(poison && data === '0, "read below the top window not a decode miss");
  end

  // Random traffic over both windows
  for (int h = 0; h < int'(users); h++) host_mix(h, 2, 1, 1);
  for (int h = 0; h < int'(users); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 1000);
    join_none
  end
  wait fork;
  hosts_wait_idle();
endtask
