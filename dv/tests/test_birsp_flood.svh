// Unexpected BIRSP flood

  bit bf_flood_on;

  // Send a BIRSP on every credit of host h
  // The host has no request of its own, so no BI ever waits on it.
  task automatic bf_flood(int h, int home);
    lpc_host_state st = hosts[h];
    while (bf_flood_on) begin
      if (st.birsp_inject.size() < 2) st.birsp_inject.push_back(bf_stray(home));
      @(posedge clk);
    end
  endtask

  // Stray BIRSP of a home
  function automatic host_birsp_t bf_stray(int home);
    host_birsp_t rsp;
    rsp.id = bi_id_t'((home << BiSlotW) | $urandom_range(0, (1 << BiSlotW) - 1));
    rsp.dirty = 1'($urandom_range(0, 1));
    rsp.poison = 1'($urandom_range(0, 1));
    rsp.data = random_line();
    return rsp;
  endfunction

  // Wait for queued BIRSPs
  task automatic bf_wait_sent(int h);
    for (int waited = 0; hosts[h].birsp_inject.size() != 0; waited++) begin
      if (waited > 1000) begin
        tb_fail($sformatf("host %0d: %0d BIRSPs still queued after 1000 cycles", h,
                          hosts[h].birsp_inject.size()));
        break;
      end
      @(posedge clk);
    end
  endtask

  // Check records and drops
  task automatic bf_check_records(input string phase, input longint strays,
                                  inout logic [31:0] drops, output int kept);
    err_rec_t    recs[$];
    logic [31:0] drops_now;
    int          others = 0;
    wait_cycles(100);
    cfg_drain_errors(recs);
    cfg_read(RegErrDrops, drops_now);
    foreach (recs[i]) begin
      if (recs[i].kind != ERR_BI_UNEXPECTED) begin
        others++;
        tb_fail($sformatf("%s: record %s source %s host %0d port %0d", phase,
                          recs[i].kind.name(), recs[i].source.name(), recs[i].host,
                          recs[i].port));
      end
    end
    kept = model.check_records(recs, 1'b1);
    $display("[%0d] %s: %0d records read, %0d matched a BIRSP, %0d of other types, ERR_DROPS %0d to %0d, %0d BIRSPs without a record",
             cycle, phase, recs.size(), kept, others, drops, drops_now, model.records_unmatched);
    tb_check(kept == recs.size() - others,
             $sformatf("%s: %0d of %0d ERR_BI_UNEXPECTED records matched no BIRSP", phase,
                       recs.size() - others - kept, recs.size() - others));
    tb_check(longint'(kept) + longint'(drops_now - drops) == strays,
             $sformatf("%s: %0d records and %0d drops for %0d unexpected BIRSPs", phase, kept,
                       drops_now - drops, strays));
    tb_check(longint'(model.records_unmatched) == longint'(drops_now - drops),
             $sformatf("%s: %0d BIRSPs left no record but ERR_DROPS rose by %0d", phase,
                       model.records_unmatched, drops_now - drops));
    drops = drops_now;
  endtask

  // Queue paced traffic
  task automatic bf_paced(int h, int unsigned permille, longint cycles);
    lpc_host_state st = hosts[h];
    int            tags[$];
    longint        queued[$];
    longint        stop = cycle + cycles;
    int unsigned   skipped = 0;
    while (cycle < stop || tags.size() != 0) begin
      for (int i = tags.size() - 1; i >= 0; i--) begin
        if (st.done[tags[i]]) begin
          qr_latency[h].push_back(int'(st.rsp_cycle[tags[i]] - queued[i]));
          tags.delete(i);
          queued.delete(i);
        end
      end
      if (cycle < stop && $urandom_range(0, 999) < permille) begin
        if (st.free_tags.size() != 0 && st.in_flight < st.max_in_flight) begin
          int tag;
          case ($urandom_range(0, 5))
            0: host_write(h, st.random_addr(), random_line(), tag);
            1: host_write_partial(h, st.random_addr(), random_line(), random_mask(), tag);
            default: begin
              host_read(h, st.random_addr(), META_NC, tag);
              tags.push_back(tag);
              queued.push_back(cycle);
            end
          endcase
        end else begin
          skipped++;
        end
      end
      if (cycle > stop + 100000) begin
        tb_fail($sformatf("host %0d: %0d paced reads never answered", h, tags.size()));
        break;
      end
      @(posedge clk);
    end
    if (skipped != 0) tb_fail($sformatf("host %0d: %0d paced requests found no tag", h, skipped));
  endtask

  // Run the paced hosts
  task automatic bf_light_phase(longint cycles, output int p99[MaxHosts],
                                output int samples[MaxHosts]);
    for (int h = 1; h < int'(NUM_HOSTS); h++) qr_latency[h].delete();
    fork
      begin
        for (int h = 1; h < int'(NUM_HOSTS); h++) begin
          fork
            automatic int hh = h;
            bf_paced(hh, 200, cycles);
          join_none
        end
        wait fork;
      end
    join
    for (int h = 1; h < int'(NUM_HOSTS); h++) begin
      p99[h] = qr_percentile(qr_latency[h], 99);
      samples[h] = qr_latency[h].size();
    end
  endtask

task automatic test_birsp_flood();
  int              flooder = 0;
  longint          cycles = 4000;
  int              per_home = 3;
  int              idle_p99[MaxHosts];
  int              idle_samples[MaxHosts];
  int              load_p99[MaxHosts];
  int              load_samples[MaxHosts];
  longint unsigned sent_before;
  longint          flood_start;
  longint          flood_cycles;
  longint          strays;
  logic [31:0]     drops;
  err_rec_t        recs[$];
  int              kept;

  if (NUM_HOSTS < 2) begin
    tb_fail("the BIRSP flood test needs at least two hosts");
    return;
  end
  u_watchdog.set_limit(300000);
  media_all(40, 40, 0, 1'b1);
  bring_up();
  qr_regions_one_home();
  for (int h = 0; h < int'(NUM_HOSTS); h++) hosts[h].max_in_flight = 256;
  cfg_drain_errors(recs);
  tb_check(recs.size() == 0, $sformatf("%0d error records after bring-up", recs.size()));
  cfg_read(RegErrDrops, drops);

  // Light hosts alone
  $display("[%0d] hosts 1 to %0d alone", cycle, NUM_HOSTS - 1);
  bf_light_phase(cycles, idle_p99, idle_samples);
  hosts_wait_idle();

  // Light hosts beside the flood
  $display("[%0d] hosts 1 to %0d beside host %0d sending unexpected BIRSPs to home 0", cycle,
           NUM_HOSTS - 1, flooder);
  sent_before = hosts[flooder].birsp_sent;
  flood_start = cycle;
  bf_flood_on = 1'b1;
  fork
    bf_flood(flooder, 0);
  join_none
  wait_cycles(200);
  bf_light_phase(cycles, load_p99, load_samples);

  // Stop the flood
  bf_flood_on = 1'b0;
  wait fork;
  bf_wait_sent(flooder);
  flood_cycles = cycle - flood_start;
  strays = longint'(hosts[flooder].birsp_sent - sent_before);
  $display("[%0d] host %0d sent %0d unexpected BIRSPs in %0d cycles (%0.2f per cycle)", cycle,
           flooder, strays, flood_cycles, real'(strays) / real'(flood_cycles));

  // Compare the 99th percentiles
  for (int h = 1; h < int'(NUM_HOSTS); h++) begin
    real ratio = (idle_p99[h] == 0) ? 99.0 : real'(load_p99[h]) / real'(idle_p99[h]);
    $display("[%0d] host %0d: p99 %0d cycles alone (%0d reads), %0d beside the flood (%0d reads)",
             cycle, h, idle_p99[h], idle_samples[h], load_p99[h], load_samples[h]);
    measure($sformatf("birsp_flood_p99_ratio_host%0d", h),
            $sformatf("ratio=%0.2f (p99 %0d/%0d cycles)", ratio, load_p99[h], idle_p99[h]),
            "<=1.50", ratio <= 1.5);
  end

  // Light hosts complete
  hosts_wait_idle();
  bf_check_records("flood of home 0", strays, drops, kept);

  // Strays to every home
  sent_before = hosts[flooder].birsp_sent;
  for (int round = 0; round < per_home; round++) begin
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      hosts[flooder].birsp_inject.push_back(bf_stray(m));
    end
  end
  bf_wait_sent(flooder);
  strays = longint'(hosts[flooder].birsp_sent - sent_before);
  $display("[%0d] host %0d sent %0d unexpected BIRSPs, %0d to every home", cycle, flooder,
           strays, per_home);
  bf_check_records("every home", strays, drops, kept);
  tb_check(kept == per_home * NUM_MEDIA,
           $sformatf("%0d of the %0d records of every home kept", kept, per_home * NUM_MEDIA));

  // Credits back, tags complete
  wait_cycles(20);
  tb_check(hosts[flooder].birsp_credits_held == 4,
           $sformatf("host %0d holds %0d BIRSP credits after the flood, not 4", flooder,
                     hosts[flooder].birsp_credits_held));
  qh_check_no_poison();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    $display("[%0d] host %0d: %0d requests issued, %0d NDR and %0d DRS", cycle, h,
             hosts[h].issued, hosts[h].ndr_seen, hosts[h].drs_seen);
    tb_check(hosts[h].ndr_seen + hosts[h].drs_seen == hosts[h].issued,
             $sformatf("host %0d: %0d responses to %0d requests", h,
                       hosts[h].ndr_seen + hosts[h].drs_seen, hosts[h].issued));
  end
endtask
