// Zeroing under host traffic

  task automatic test_cfg_bg_progress();
    int unsigned     t[MaxWays];
    longint unsigned e = EXTENT_BYTES;
    longint unsigned base = 64'h1_0000_0000;
    int unsigned     index = MEDIA_EXTENTS - 1;
    longint unsigned lines = e >> LineOffsetW;
    longint unsigned bound = lines * 34 + 3000;
    longint          start;
    longint          elapsed;
    longint unsigned served_before;
    longint unsigned served;
    int unsigned     seen;

    if (!FEATURE_DC || NUM_MEDIA * MEDIA_EXTENTS <= NUM_HOSTS) begin
      tb_fail("cfg_bg_progress needs FEATURE_DC");
      return;
    end
    bring_up();

    // Point hosts at port 0
    cfgt_targets(0, t);
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      cfgt_decoder_ok(h, 0, base, e, longint'(h) * e, WAYS_1, GRAN_256B, t);
      cfgt_add(h, 1, MaxHosts'(1) << h, 1'b0);
      hosts[h].region_base.push_back(base >> LineOffsetW);
      hosts[h].region_lines.push_back(lines);
      host_mix(h, 2, 1, 0);
    end
    cfgt_decoder_ok(0, 1, base + 64'h1000_0000, e, longint'(index) * e, WAYS_1, GRAN_256B, t);
    cfgt_add(index, 1, 1, 1'b0);
    media_latency(0, 40, 40);
    media_stall(0, 0, 0, 0, 0, 0);

    // Flood port 0
    stream_stop = 1'b0;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      automatic int host = h;
      fork
        host_stream(host, 0);
      join_none
    end
    wait_cycles(2000);

    // Release and time zeroing
    served_before = mon_drs_count + mon_ndr_count;
    start = cycle;
    cfgt_release(index, 1);
    cfgt_wait_free_ordered(index, seen);
    elapsed = cycle - start;
    served = mon_drs_count + mon_ndr_count - served_before;
    stream_stop = 1'b1;
    hosts_wait_idle(50000);
    $display("[%0d] extent of %0d lines FREE after %0d cycles under load, %0d host ops served",
             cycle, lines, elapsed, served);
    tb_check(elapsed <= longint'(bound),
             $sformatf("zeroing under load took %0d cycles, bound %0d", elapsed, bound));
    tb_check(served > longint'(elapsed) / 2,
             $sformatf("home served %0d host ops in %0d cycles, the load did not saturate it",
                       served, elapsed));
    $display("[%0d] cfg_bg_progress done", cycle);
  endtask
