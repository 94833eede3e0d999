// Several hosts on one line

task automatic test_same_line_hosts();
  int unsigned         ways = default_ways();
  int unsigned         extents = 1;
  longint unsigned     size = longint'(ways) * extents * EXTENT_BYTES;
  longint unsigned     dpa_base = longint'(MEDIA_EXTENTS - extents) << EXTENT_SHIFT;
  logic [MaxHosts-1:0] all_hosts = (MaxHosts'(1) << NUM_HOSTS) - 1;
  int unsigned         targets[MaxWays];

  media_all(1, 40, 10, 1'b1);
  bring_up();

  // Top extent for every host
  for (int i = 0; i < MaxWays; i++) targets[i] = i % NUM_MEDIA;
  if (FEATURE_DC) begin
    for (int i = 0; i < int'(ways); i++) begin
      mb_rc_e rc;
      cfg_add_extent(targets[i] * MEDIA_EXTENTS + MEDIA_EXTENTS - extents, extents, all_hosts,
                     NUM_HOSTS > 1, rc);
      tb_check(rc == MB_RC_OK, $sformatf("shared ADD_EXTENT returned %s", rc.name()));
    end
  end

  // Different HPA per host
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    dec_status_e     status;
    longint unsigned base = 64'h10_0000_0000 + longint'(h) * 64'h1_0000_0000;
    cfg_commit_decoder(h, 0, base, size, dpa_base, ways_code(ways), gran_code(256), targets,
                       1'b0, status);
    tb_check(status == DEC_ST_OK, $sformatf("host %0d: commit returned %s", h, status.name()));
    dec_info[h][0].valid = 1'b1;
    dec_info[h][0].hpa_base = base;
    dec_info[h][0].size = size;
    dec_info[h][0].dpa_base = dpa_base;
    dec_info[h][0].ways = longint'(ways);
    dec_info[h][0].gran = 256;
    dec_info[h][0].targets = targets;
    hosts[h].region_base.push_back(base >> LineOffsetW);
    hosts[h].region_lines.push_back(size >> LineOffsetW);
  end
  $display("[%0d] shared region mapped for %0d hosts", cycle, NUM_HOSTS);

  // Same lines from every host
  for (int round = 0; round < 3; round++) begin
    int unsigned lines = (round == 0) ? 1 : (round == 1 ? 4 : 32);

    // Allow each round its own time, because one line serializes every host
    u_watchdog.set_limit(200000);
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      hosts[h].region_lines[0] = lines;
      hosts[h].max_in_flight = 32;
      host_mix(h, 2, 2, 1);
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      fork
        automatic int hh = h;
        host_stream(hh, 600);
      join_none
    end
    wait fork;
    hosts_wait_idle();
    $display("[%0d] round over %0d lines done", cycle, lines);
  end
endtask
