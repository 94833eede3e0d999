// Patrol scrub

  // Scrub interval and passes
  task automatic test_ras_scrub_rate();
    int unsigned interval = 37;
    int          reads = 120;
    longint      lines = qr_port_lines();
    longint      delta_low = 64'h7FFF_FFFF_FFFF_FFFF;
    longint      delta_high = 0;
    longint      delta_sum = 0;
    longint      delta_count = 0;
    logic [31:0] passes;
    logic [31:0] status;
    longint      pass_start;
    longint      pass_cycles;
    int          bad_order = 0;

    if (!FEATURE_SCRUB) begin
      tb_fail("the scrub test needs a build with the patrol scrub");
      return;
    end
    u_watchdog.set_limit(lines * 3 + 100000);
    media_all(40, 40, 0, 1'b1);
    bring_up();

    // Scrub interval
    $display("[%0d] scrub at an interval of %0d cycles", cycle, interval);
    qr_scrub_watch_start();
    qr_scrub_start(interval);
    wait_cycles(int'(interval) * reads);
    qr_scrub_stop();
    qr_scrub_watch = 1'b0;
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      tb_check(qr_ar_line[m].size() >= reads - 2,
               $sformatf("media %0d: %0d scrub reads in %0d intervals", m, qr_ar_line[m].size(),
                         reads));
      for (int i = 0; i < qr_ar_line[m].size(); i++) begin
        if (qr_ar_line[m][i] != longint'(i)) bad_order++;
        if (i != 0) begin
          longint delta = qr_ar_cycle[m][i] - qr_ar_cycle[m][i-1];
          if (delta < delta_low) delta_low = delta;
          if (delta > delta_high) delta_high = delta;
          delta_sum += delta;
          delta_count++;
        end
      end
    end
    tb_check(bad_order == 0, $sformatf("%0d scrub reads out of line order", bad_order));
    measure("scrub_interval",
            $sformatf("cycles=%0.2f (min %0d, max %0d over %0d gaps)",
                      real'(delta_sum) / real'(delta_count), delta_low, delta_high, delta_count),
            $sformatf("=%0d", interval), delta_low == interval && delta_high == interval);

    // Whole pass, shortest interval
    $display("[%0d] one pass of %0d lines per port at an interval of 2", cycle, lines);
    cfg_write(RegIrqStatus, 32'h10);
    qr_scrub_watch_start();
    pass_start = cycle;
    qr_scrub_start(2);
    forever begin
      cfg_read(RegScrubPasses, passes);
      if (passes >= 1) break;
      if (cycle - pass_start > lines * 3 + 2000) begin
        tb_fail("SCRUB_PASSES never counted a pass");
        break;
      end
      wait_cycles(50);
    end
    pass_cycles = cycle - pass_start;
    wait_cycles(200);
    qr_scrub_stop();
    qr_scrub_watch = 1'b0;
    cfg_read(RegIrqStatus, status);
    tb_check(status[4], "IRQ_STATUS.SCRUB_WRAP not set after a pass");
    tb_check(passes == 1, $sformatf("SCRUB_PASSES %0d after one pass", passes));
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      int visits[longint];
      int missing = 0;
      int repeated = 0;
      tb_check(qr_ar_line[m].size() > lines,
               $sformatf("media %0d: %0d scrub reads, fewer than one pass of %0d", m,
                         qr_ar_line[m].size(), lines));
      for (int i = 0; i < qr_ar_line[m].size() && i < lines; i++) begin
        if (visits.exists(qr_ar_line[m][i])) visits[qr_ar_line[m][i]]++;
        else visits[qr_ar_line[m][i]] = 1;
        if (qr_ar_line[m][i] != longint'(i)) bad_order++;
      end
      for (longint l = 0; l < lines; l++) begin
        if (!visits.exists(l)) missing++;
        else if (visits[l] != 1) repeated++;
      end
      if (qr_ar_line[m].size() > lines && qr_ar_line[m][lines] != 0) bad_order++;
      tb_check(missing == 0 && repeated == 0,
               $sformatf("media %0d: %0d lines not read and %0d read more than once in a pass",
                         m, missing, repeated));
    end
    tb_check(bad_order == 0,
             $sformatf("%0d scrub reads out of line order or not wrapping to line 0", bad_order));
    $display("[%0d] pass of %0d lines on each of %0d ports counted after %0d cycles", cycle,
             lines, NUM_MEDIA, pass_cycles);
    measure("scrub_pass", $sformatf("lines_per_port_once=%0d", (bad_order == 0) ? lines : -1),
            $sformatf("=%0d", lines), bad_order == 0);
  endtask

  // Poison under the scrub
  task automatic test_ras_scrub_corner();
    hpa_line_t        addr;
    int               port;
    longint           line;
    int               r1;
    int               w1;
    int               r2;
    logic [DataW-1:0] data;
    logic [DataW-1:0] partial = random_line();
    logic [MaskW-1:0] mask = random_mask() & ~64'h1;
    bit               poison;
    bit               ok;
    err_rec_t         scrub_recs[$];
    err_rec_t         media_recs[$];
    int               others;
    longint           ar_cycles[$];
    bit               r1_waiting;

    if (!FEATURE_SCRUB) begin
      tb_fail("the scrub test needs a build with the patrol scrub");
      return;
    end
    u_watchdog.set_limit(150000);
    media_all(100, 100, 0, 1'b1);
    setup_default();
    addr = line_at(0, 0, 0, 40);
    qr_locate(0, addr, port, line);
    shadow_full_write(0, addr, random_line());
    media_poison(port, line, MEDIA_POISON);
    $display("[%0d] line %0d of media %0d poisoned", cycle, line, port);

    // Requests as scrub arrives
    qr_scrub_watch_start();
    qr_scrub_start(16);
    qr_scrub_wait_progress(line, line * 16 + 5000);
    host_read(0, addr, META_NC, r1);
    qr_scrub_wait_progress(line + 1, 1000);
    r1_waiting = !hosts[0].done[r1];
    wait_cycles(4);
    host_write_partial(0, addr, partial, mask, w1);
    host_read(0, addr, META_NC, r2);
    shadow_write(0, addr, partial, mask);
    host_wait(0, r1, data, poison, ok);
    tb_check(ok && poison, "host read racing the scrub read got no poison");
    host_wait(0, w1, data, poison, ok);
    tb_check(ok && !poison, "partial write to the poisoned line answered with poison");
    host_wait(0, r2, data, poison, ok);
    tb_check(ok && poison, "host read after the partial write got no poison");
    tb_check(data == shadow_get(0, addr),
             "poisoned read after the partial write did not return the merged line");
    qr_scrub_wait_progress(line + 4, 5000);
    qr_scrub_stop();
    qr_scrub_watch = 1'b0;

    // The scrub started its read while the first host read was waiting, and the home
    // served two host reads and one scrub read of the line, one at a time
    tb_check(r1_waiting, "the first host read was answered before the scrub started its read");
    foreach (qr_ar_line[port][i]) begin
      if (qr_ar_line[port][i] == line) ar_cycles.push_back(qr_ar_cycle[port][i]);
    end
    tb_check(ar_cycles.size() == 3,
             $sformatf("%0d reads of the line at media, expected two host reads and one scrub read",
                       ar_cycles.size()));
    $display("[%0d] %0d reads of the line at media, at cycles %p", cycle, ar_cycles.size(),
             ar_cycles);

    // Scrub and media records
    wait_cycles(20);
    qr_take_records(SRC_SCRUB, ERR_SCRUB_POISON, scrub_recs, others);
    tb_check(scrub_recs.size() == 1,
             $sformatf("%0d scrub poison records, expected 1", scrub_recs.size()));
    foreach (scrub_recs[i]) begin
      tb_check(scrub_recs[i].port == MediaW'(port) &&
               scrub_recs[i].addr == HpaW'(line << LineOffsetW) && scrub_recs[i].host == 0 &&
               scrub_recs[i].tag == 0,
               $sformatf("scrub record port %0d addr 0x%0h host %0d tag 0x%0h, expected port %0d addr 0x%0h host 0 tag 0",
                         scrub_recs[i].port, scrub_recs[i].addr, scrub_recs[i].host,
                         scrub_recs[i].tag, port, line << LineOffsetW));
    end
    tb_check(others == 2, $sformatf("%0d other records, expected one per poisoned host read",
                                    others));

    // Full write clears poison
    shadow_full_write(0, addr, random_line());
    check_read(0, addr);
    qr_scrub_start(16);
    qr_scrub_wait_progress(line + 4, line * 16 + 5000);
    qr_scrub_stop();
    qr_take_records(SRC_SCRUB, ERR_SCRUB_POISON, scrub_recs, others);
    tb_check(scrub_recs.size() == 0 && others == 0,
             $sformatf("%0d scrub records and %0d others after the full write",
                       scrub_recs.size(), others));
  endtask
