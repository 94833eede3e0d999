// Reset placed after a BIRSP

  // Edges since reset with rst_n high, the first edge of each credit, and NDRs per host
  bit     rb_watch;
  longint rb_edges;
  longint rb_req_first[MaxHosts];
  longint rb_birsp_first[MaxHosts];
  longint rb_ndrs[MaxHosts];

  always @(posedge clk) begin
    if (rb_watch) begin
      if (!rst_n) begin
        rb_edges = 0;
        for (int h = 0; h < MaxHosts; h++) begin
          rb_req_first[h] = -1;
          rb_birsp_first[h] = -1;
          rb_ndrs[h] = 0;
        end
      end else begin
        rb_edges++;
        for (int h = 0; h < int'(NUM_HOSTS); h++) begin
          if (host_req_credit[h] && rb_req_first[h] < 0) rb_req_first[h] = rb_edges;
          if (host_birsp_credit[h] && rb_birsp_first[h] < 0) rb_birsp_first[h] = rb_edges;
          if (host_ndr_valid[h]) rb_ndrs[h]++;
        end
      end
    end
  end

  // Share extent 0
  task automatic rb_share(int holder, int writer, longint unsigned base);
    int unsigned t[MaxWays];
    cfg_wait_ready();
    env.cfg_wait_extent_free(0);
    cfgt_targets(0, t);
    cfgt_add(0, 1, (MaxHosts'(1) << holder) | (MaxHosts'(1) << writer), 1'b1);
    cfgt_decoder_ok(holder, 0, base, EXTENT_BYTES, 0, WAYS_1, GRAN_256B, t);
    cfgt_decoder_ok(writer, 0, base, EXTENT_BYTES, 0, WAYS_1, GRAN_256B, t);
  endtask

  // Check what a reset gives: no response to the lost write, credits, the first access
  task automatic rb_after_reset(int writer, string what);
    longint           first_cycle = longint'(NUM_MEDIA * MEDIA_EXTENTS) + 2;
    host_req_t        probe;
    logic [DataW-1:0] data;
    bit               poison;
    bit               ok;

    // Queue a read
    probe.opcode = OP_RD;
    probe.meta = META_NC;
    probe.addr = hpa_line_t'(64'h1_0000_0000 >> LineOffsetW);
    probe.tag = TagW'(1);
    probe.mask = '0;
    probe.data = '0;
    hosts[writer].claim_tag(1);
    hosts[writer].push(probe, 1'b1, 1'b0);

    // Probe misses in decode
    host_wait(writer, 1, data, poison, ok);
    tb_check(ok && poison && data === '0,
             $sformatf("%s: first read after reset not answered as a decode miss", what));
    wait_cycles(REQ_CREDITS + 8);

    // Credits back in one cycle
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      tb_check(rb_req_first[h] == first_cycle + 1 && rb_birsp_first[h] == first_cycle + 1,
               $sformatf("%s: host %0d first REQ credit in cycle %0d and BIRSP credit in %0d, expected %0d",
                         what, h, rb_req_first[h] - 1, rb_birsp_first[h] - 1, first_cycle));
      tb_check(hosts[h].req_credits_held == REQ_CREDITS && hosts[h].birsp_credits_held == 4,
               $sformatf("%s: host %0d holds %0d REQ and %0d BIRSP credits after reset", what, h,
                         hosts[h].req_credits_held, hosts[h].birsp_credits_held));
    end
    tb_check(rb_ndrs[writer] == 0,
             $sformatf("%s: %0d NDRs to the writer after reset, its write was discarded", what,
                       rb_ndrs[writer]));
    $display("[%0d] %s: first access after reset served, credits from cycle %0d", cycle, what,
             rb_req_first[writer] - 1);
  endtask

  task automatic test_reset_birsp();
    int              holder = 0;
    int              writer = 1;
    int              offsets = 12;
    longint unsigned base = 64'h1_0000_0000;
    hpa_line_t       first_line = hpa_line_t'(base >> LineOffsetW);
    hpa_line_t       line;
    longint unsigned bireqs;
    longint          sent;
    int              tag;
    logic [DataW-1:0] data;
    bit              poison;
    string           what;

    if (!FEATURE_SF || !FEATURE_DC || NUM_HOSTS < 2) begin
      tb_fail("reset_birsp needs the snoop filter, dynamic capacity and two hosts");
      return;
    end
    rb_watch = 1'b1;
    for (int k = 0; k < offsets; k++) begin
      what = $sformatf("offset %0d", k);

      // Fill the holder shared
      rb_share(holder, writer, base);
      line = first_line + hpa_line_t'(k);
      env.bi_hold(holder, 1'b0);
      sf_fill(holder, line, 1'b0);
      env.bi_hold(holder, 1'b1);

      // Write sends a BIREQ
      bireqs = hosts[holder].bireq_seen;
      host_write(writer, line, random_line(), tag);
      for (int waited = 0; hosts[holder].bireq_seen == bireqs; waited++) begin
        if (waited > 2000) begin
          tb_fail($sformatf("%s: the write sent no BIREQ to host %0d", what, holder));
          return;
        end
        @(posedge clk);
      end
      wait_cycles(hosts[holder].bi_delay_max + 4);
      tb_check(!hosts[writer].done[tag], $sformatf("%s: write completed before its BI", what));

      // Release the answer
      env.bi_hold(holder, 1'b0);
      for (int waited = 0; ; waited++) begin
        @(posedge clk);
        if (host_birsp_valid[holder]) break;
        if (waited > 100) begin
          tb_fail($sformatf("%s: host %0d never answered its BIREQ", what, holder));
          return;
        end
      end
      sent = cycle;

      // Assert rst_n k cycles later
      repeat (k) @(posedge clk);
      $display("[%0d] %s: reset %0d cycles after the BIRSP of host %0d in cycle %0d", cycle, what,
               k, holder, sent);
      reset_dut();
      rb_after_reset(writer, what);
    end

    // Serve the traffic again
    rb_share(holder, writer, base);
    env.bi_hold(holder, 1'b0);
    line = first_line + hpa_line_t'(offsets);
    sf_fill(holder, line, 1'b0);
    host_write_wait(writer, line, cfgt_pattern(4, line), poison);
    tb_check(!poison, "write after the last reset poisoned");
    host_read_wait(holder, line, META_NC, data, poison);
    tb_check(!poison && data == cfgt_pattern(4, line), "read after the last reset wrong");
    rb_watch = 1'b0;
    $display("[%0d] reset_birsp done, %0d resets placed", cycle, offsets);
  endtask
