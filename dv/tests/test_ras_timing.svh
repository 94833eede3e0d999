// Error-record bound and corrected-error threshold timing

  // Background APB reads
  bit          rt_reader_run;
  bit          rt_reader_busy;
  logic [15:0] rt_reader_addr[$];

  task automatic rt_reader_start(logic [15:0] addrs[$]);
    rt_reader_addr = addrs;
    rt_reader_run = 1'b1;
    rt_reader_busy = 1'b1;
    u_apb.gap_max = 0;
    fork
      begin
        int     next = 0;
        longint tickets[$];
        while (rt_reader_run) begin
          if (apb_q.size() < 2) begin
            apb_req_t req;
            req.write = 1'b0;
            req.addr = rt_reader_addr[next];
            req.wdata = '0;
            req.strb = '0;
            next = (next + 1) % rt_reader_addr.size();
            tickets.push_back(apb_tickets);
            apb_tickets += 1;
            apb_q.push_back(req);
          end
          @(clk_tick);
        end
        foreach (tickets[i]) begin
          while (!apb_results.exists(tickets[i])) @(clk_tick);
          tb_check(apb_results[tickets[i]].ok, "background APB read did not complete");
          apb_results.delete(tickets[i]);
        end
        rt_reader_busy = 1'b0;
      end
    join_none
  endtask

  task automatic rt_reader_stop();
    rt_reader_run = 1'b0;
    while (rt_reader_busy) @(clk_tick);
    u_apb.gap_max = 2;
  endtask

  // First logged event
  function automatic longint rt_first(longint events[$], longint from);
    foreach (events[i]) if (events[i] >= from) return events[i];
    return -1;
  endfunction

  function automatic longint rt_first_media(pm_media_event_t events[$], longint from,
                                            bit write, int bit_index);
    foreach (events[i]) begin
      if (events[i].cycle < from) continue;
      if (write && events[i].resp[1]) return events[i].cycle;
      if (!write && bit_index >= 0 && events[i].user[bit_index]) return events[i].cycle;
      if (!write && bit_index < 0 && events[i].resp[1]) return events[i].cycle;
    end
    return -1;
  endfunction

  // Check ERR_LEVEL around one event and return whether a read fell before event + 2
  // The bound counts from the latest cycle the specification allows for the event.
  function automatic bit rt_check_level(string what, longint event_cycle, longint bound_from);
    bit early = 1'b0;
    bit late = 1'b0;
    foreach (pm_apb_reads[i]) begin
      automatic pm_apb_read_t r = pm_apb_reads[i];
      if (r.addr != RegErrLevel || r.cycle < event_cycle) continue;
      if (r.cycle < event_cycle + 2) begin
        early = 1'b1;
        tb_check(r.data[5:0] == 0,
                 $sformatf("%s: ERR_LEVEL %0d read in cycle %0d, event in cycle %0d, no record may count before event + 2",
                           what, r.data[5:0], r.cycle, event_cycle));
      end
      if (!late && r.cycle >= bound_from + 16) begin
        late = 1'b1;
        tb_check(r.data[5:0] == 1,
                 $sformatf("%s: ERR_LEVEL %0d read in cycle %0d, event in cycle %0d, one record expected within 16 cycles",
                           what, r.data[5:0], r.cycle, bound_from));
      end
    end
    tb_check(late, $sformatf("%s: no ERR_LEVEL read at or after cycle %0d", what, bound_from + 16));

    // Print the first counting read
    foreach (pm_apb_reads[i]) begin
      if (pm_apb_reads[i].addr == RegErrLevel && pm_apb_reads[i].cycle >= event_cycle &&
          pm_apb_reads[i].data[5:0] != 0) begin
        $display("[%0d] %s: ERR_LEVEL first counted by the read of event + %0d", cycle, what,
                 pm_apb_reads[i].cycle - event_cycle);
        break;
      end
    end
    return early;
  endfunction

  // First APB read
  function automatic longint rt_first_read(longint from);
    foreach (pm_apb_reads[i]) if (pm_apb_reads[i].cycle >= from) return pm_apb_reads[i].cycle;
    return -1;
  endfunction

  // Expect one record
  task automatic rt_expect_record(string what, err_type_e kind);
    err_rec_t    recs[$];
    logic [31:0] drops;
    cfg_drain_errors(recs);
    cfg_read(RegErrDrops, drops);
    tb_check(recs.size() == 1 && recs[0].kind == kind && drops == 0,
             $sformatf("%s: %0d records, first %s, %0d drops, expected one %s", what, recs.size(),
                       (recs.size() != 0) ? recs[0].kind.name() : "none", drops, kind.name()));
  endtask

  task automatic test_ras_record_bound();
    string       names[7] = '{"decode miss", "denied request", "duplicate tag", "media R error",
                              "media B error", "stray BIRSP", "corrected-error threshold"};
    logic [15:0] level_only[$] = '{RegErrLevel};
    int          next_line = 16;
    bit          deny_ready = 1'b0;
    err_rec_t    recs[$];

    u_watchdog.set_limit(150000);
    media_all(20, 20, 0, 1'b0);
    setup_default();

    // Map decoder 2 on free extents
    if (FEATURE_DC) begin
      dec_status_e     status;
      longint unsigned spare = longint'(NUM_HOSTS * default_extents()) << EXTENT_SHIFT;
      int unsigned     targets[MaxWays] = dec_info[0][0].targets;
      if (spare + (longint'(default_extents()) << EXTENT_SHIFT) <=
          (longint'(MEDIA_EXTENTS) << EXTENT_SHIFT)) begin
        cfg_commit_decoder(0, 2, 64'h30_0000_0000, dec_info[0][0].size, spare,
                           ways_code(dec_info[0][0].ways), gran_code(256), targets, 1'b0, status);
        deny_ready = status == DEC_ST_OK;
      end
    end
    cfg_drain_errors(recs);

    for (int kind = 0; kind < 7; kind++) begin
      int early_count = 0;
      if (kind == 1 && !deny_ready) begin
        tb_fail("denied request: no decoder onto unallocated extents in this build");
        continue;
      end
      if (kind == 5 && !FEATURE_SF) begin
        $display("[%0d] stray BIRSP left out: this build has no snoop filter", cycle);
        continue;
      end
      // Shift until before event + 2
      for (int rep = 0; rep < 9 && !(rep >= 3 && early_count != 0); rep++) begin
        string            what = $sformatf("%s, repetition %0d", names[kind], rep);
        hpa_line_t        addr = line_at(0, 0, 0, next_line);
        int               port;
        longint           line;
        int               tag;
        int               first_tag = -1;
        longint           start;
        longint           event_cycle = -1;
        longint           bound_from;
        logic [DataW-1:0] data;
        bit               poison;
        bit               ok;
        next_line++;
        qr_locate(0, addr, port, line);

        // Prepare the cause
        case (kind)
          2: begin
            medias[port].freeze_ar = 1'b1;
            host_read(0, addr, META_NC, first_tag);
            wait_cycles(30);
          end
          3: media_poison(port, line, MEDIA_POISON);
          4: media_write_error(port, line, 1'b1);
          6: begin
            cfg_write(RegCeClear, 32'h1 << port);
            cfg_write(RegCeThreshold + 16'(4 * port), 32'd1);
            media_corrected(port, line, 1'b1);
          end
          default: ;
        endcase
        cr_quiet_media();

        // Read ERR_LEVEL back to back
        pm_log_clear();
        pm_log = 1'b1;
        rt_reader_start(level_only);
        wait_cycles(12 + rep);
        start = cycle;
        case (kind)
          0: host_read(0, hpa_line_t'(64'h8_0000_0000_0000 >> LineOffsetW) + hpa_line_t'(rep),
                       META_NC, tag);
          1: host_read(0, hpa_line_t'(64'h30_0000_0000 >> LineOffsetW) + hpa_line_t'(rep),
                       META_NC, tag);
          2: begin
            host_req_t dup;
            dup.opcode = OP_RD;
            dup.meta = META_NC;
            dup.addr = line_at(0, 0, 1, next_line);
            dup.tag = TagW'(first_tag);
            dup.mask = '0;
            dup.data = '0;
            host_send_raw(0, dup);
          end
          3, 6: host_read(0, addr, META_NC, tag);
          4: host_write(0, addr, random_line(), tag);
          5: begin
            host_birsp_t rsp;
            rsp.id = BiIdW'(3);
            rsp.dirty = 1'b0;
            rsp.poison = 1'b0;
            rsp.data = '0;
            hosts[0].birsp_inject.push_back(rsp);
          end
          default: ;
        endcase

        // Find the port event
        for (int waited = 0; waited < 400 && event_cycle < 0; waited++) begin
          @(clk_tick);
          case (kind)
            0, 1, 2: event_cycle = rt_first(pm_req_events[0], start);
            3: event_cycle = rt_first_media(pm_r_events[port], start, 1'b0, 0);
            4: event_cycle = rt_first_media(pm_b_events[port], start, 1'b1, -1);
            5: event_cycle = rt_first(pm_birsp_events[0], start);
            6: event_cycle = rt_first_media(pm_r_events[port], start, 1'b0, 1);
            default: ;
          endcase
        end
        if (event_cycle < 0) begin
          rt_reader_stop();
          pm_log = 1'b0;
          tb_fail($sformatf("%s: no port event within 400 cycles", what));
          continue;
        end

        // Stray BIRSP at the head
        bound_from = (kind == 5) ? event_cycle + 1 : event_cycle;
        while (cycle < bound_from + 24) @(clk_tick);
        rt_reader_stop();
        pm_log = 1'b0;
        if (rt_check_level(what, event_cycle, bound_from)) early_count++;
        $display("[%0d] %s: event in cycle %0d, first ERR_LEVEL read at event + %0d", cycle,
                 what, event_cycle, rt_first_read(event_cycle) - event_cycle);

        // Finish and take the record
        if (kind == 2) medias[port].freeze_ar = 1'b0;
        if (kind inside {0, 1, 3, 4, 6}) begin
          host_wait(0, tag, data, poison, ok);
          tb_check(ok && poison == (kind != 6),
                   $sformatf("%s: response ok %0d poison %0d", what, ok, poison));
        end
        if (kind == 2) host_wait(0, first_tag, data, poison, ok);
        if (kind == 3) media_poison(port, line, MEDIA_OK);
        if (kind == 6) media_corrected(port, line, 1'b0);
        hosts_wait_idle(20000);
        case (kind)
          0: rt_expect_record(what, ERR_DECODE_MISS);
          1: rt_expect_record(what, ERR_DENIED);
          2: rt_expect_record(what, ERR_TAG_DUPLICATE);
          3: rt_expect_record(what, ERR_MEDIA_POISON);
          4: rt_expect_record(what, ERR_MEDIA_WRITE);
          5: rt_expect_record(what, ERR_BI_UNEXPECTED);
          6: rt_expect_record(what, ERR_CORRECTED);
          default: ;
        endcase
      end
      tb_check(early_count != 0,
               $sformatf("%s: no ERR_LEVEL read fell before event + 2 in any repetition",
                         names[kind]));
    end
    for (int m = 0; m < int'(NUM_MEDIA); m++) cfg_write(RegCeThreshold + 16'(4 * m), 32'd0);
  endtask

  // Wait for idle media
  task automatic cr_quiet_media();
    for (int waited = 0; waited < 2000; waited++) begin
      bit busy = 1'b0;
      for (int m = 0; m < int'(NUM_MEDIA); m++) begin
        if (!(medias[m].freeze_ar) && (medias[m].pending != 0 || media_awvalid[m] ||
                                       media_wvalid[m] || media_arvalid[m])) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge clk);
    end
    wait_cycles(4);
  endtask

  task automatic test_ras_ce_timing();
    logic [15:0] both[$];
    hpa_line_t   addr;
    int          port;
    longint      line;
    bit          seen_count[4];
    bit          seen_status[5];
    err_rec_t    recs[$];

    u_watchdog.set_limit(100000);
    media_all(20, 20, 0, 1'b0);
    setup_default();
    addr = line_at(0, 0, 0, 40);
    qr_locate(0, addr, port, line);
    both = '{RegCeCount + 16'(4 * port), RegIrqStatus};
    media_corrected(port, line, 1'b1);
    cfg_write(RegIrqEnable, 32'h20);
    $display("[%0d] corrected reads of port %0d against a threshold of 1", cycle, port);

    // Shift around both edges
    for (int rep = 0; rep < 16 && !(rep >= 6 && seen_count[1] && seen_count[2] &&
                                    seen_status[2] && seen_status[3]); rep++) begin
      string            what = $sformatf("repetition %0d", rep);
      int               tag;
      longint           start;
      longint           t = -1;
      logic [DataW-1:0] data;
      bit               poison;
      bit               ok;

      // Clear and arm threshold 1
      cfg_write(RegCeClear, 32'h1 << port);
      cfg_write(RegCeThreshold + 16'(4 * port), 32'd1);
      cfg_write(RegIrqStatus, 32'h3F);
      cfg_drain_errors(recs);
      wait_cycles(4);
      tb_check(irq === 1'b0, $sformatf("%s: irq high before the corrected read", what));

      // Alternate CE_COUNT and IRQ_STATUS
      pm_log_clear();
      pm_log = 1'b1;
      rt_reader_start(both);
      wait_cycles(12 + rep);
      start = cycle;
      host_read(0, addr, META_NC, tag);
      for (int waited = 0; waited < 400 && t < 0; waited++) begin
        @(clk_tick);
        t = rt_first_media(pm_r_events[port], start, 1'b0, 1);
      end
      if (t < 0) begin
        rt_reader_stop();
        pm_log = 1'b0;
        tb_fail($sformatf("%s: no corrected R beat within 400 cycles", what));
        continue;
      end
      while (cycle < t + 30) @(clk_tick);
      rt_reader_stop();
      pm_log = 1'b0;

      // Count at t + 3, status at t + 4
      foreach (pm_apb_reads[i]) begin
        automatic pm_apb_read_t r = pm_apb_reads[i];
        if (r.cycle < t) continue;
        if (r.addr == RegCeCount + 16'(4 * port)) begin
          automatic int expected = (r.cycle >= t + 3) ? 1 : 0;
          tb_check(r.data[15:0] == 16'(expected),
                   $sformatf("%s: CE_COUNT %0d read in cycle t + %0d, expected %0d", what,
                             r.data[15:0], r.cycle - t, expected));
          if (r.cycle - t >= 1 && r.cycle - t <= 4) seen_count[r.cycle - t - 1] = 1'b1;
        end else if (r.addr == RegIrqStatus) begin
          automatic bit expected = r.cycle >= t + 4;
          tb_check(r.data[5] == expected,
                   $sformatf("%s: IRQ_STATUS.CE_THRESHOLD %0d read in cycle t + %0d, expected %0d",
                             what, r.data[5], r.cycle - t, expected));
          if (r.cycle - t >= 1 && r.cycle - t <= 5) seen_status[r.cycle - t - 1] = 1'b1;
        end
      end

      // irq one cycle after status
      for (longint c = t; c < t + 30; c++) begin
        automatic bit expected = c >= t + 5;
        if (!pm_irq_seen.exists(c)) continue;
        tb_check(pm_irq_seen[c] == expected,
                 $sformatf("%s: irq %0d in cycle t + %0d, expected %0d", what, pm_irq_seen[c],
                           c - t, expected));
      end
      $display("[%0d] %s: corrected R beat in cycle %0d, first read at t + %0d", cycle, what, t,
               rt_first_read(t) - t);
      host_wait(0, tag, data, poison, ok);
      tb_check(ok && !poison, $sformatf("%s: corrected read ok %0d poison %0d", what, ok, poison));
    end

    // Reads around each edge
    tb_check(seen_count[1] && seen_count[2],
             "CE_COUNT was not read in both cycles t + 2 and t + 3");
    tb_check(seen_status[2] && seen_status[3],
             "IRQ_STATUS was not read in both cycles t + 3 and t + 4");
    cfg_write(RegIrqStatus, 32'h3F);
    cfg_write(RegIrqEnable, 32'h0);
    cfg_write(RegCeThreshold + 16'(4 * port), 32'd0);
    cfg_drain_errors(recs);
    media_corrected(port, line, 1'b0);
  endtask
