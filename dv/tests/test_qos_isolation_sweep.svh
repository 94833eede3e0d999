// Read latency isolation over many stimuli

  localparam real IsoLimit = 1.5;

  // Latencies of the current phase, one queue per host, and the times that a
  // host's offers of the last 40 cycles reached 12
  int iso_latency[MaxHosts][$];
  int iso_bursts[MaxHosts];

  // Parts of each latency, printed for the slowest reads with +ISO_DETAIL
  int iso_credit_wait[MaxHosts][$];
  int iso_open_at_offer[MaxHosts][$];

  // Offer a RD NC with a chance per mille in every cycle and keep the latency of each
  // from the cycle of the offer to the cycle of its DRS
  // A line that the host still reads is not offered again, because a read behind
  // another read of its line waits for that one's data and would time the host's
  // own order rather than the flood.
  task automatic iso_offer_reads(int h, int unsigned permille, longint cycles);
    lpc_host_state st = hosts[h];
    int            tags[$];
    longint        offered[$];
    int            open_at_offer[$];
    hpa_line_t     lines[$];
    longint        recent[$];
    bit            busy[hpa_line_t];
    longint        stop = cycle + cycles;
    int unsigned   skipped = 0;
    while (cycle < stop || tags.size() != 0) begin
      for (int i = tags.size() - 1; i >= 0; i--) begin
        if (st.done[tags[i]]) begin
          iso_latency[h].push_back(int'(st.rsp_cycle[tags[i]] - offered[i]));
          iso_credit_wait[h].push_back(int'(st.sent_cycle[tags[i]] - offered[i]));
          iso_open_at_offer[h].push_back(open_at_offer[i]);
          busy.delete(lines[i]);
          tags.delete(i);
          offered.delete(i);
          open_at_offer.delete(i);
          lines.delete(i);
        end
      end

      // Offer in the next cycle, whose falling edge sends it when a credit is there
      if (cycle < stop && $urandom_range(0, 999) < permille) begin
        if (st.free_tags.size() != 0 && st.in_flight < st.max_in_flight) begin
          hpa_line_t addr = st.random_addr();
          int        tag;
          while (busy.exists(addr)) addr = st.random_addr();
          host_read(h, addr, META_NC, tag);
          busy[addr] = 1'b1;
          open_at_offer.push_back(tags.size());
          tags.push_back(tag);
          offered.push_back(cycle + 1);
          lines.push_back(addr);

          // Count bursts of 12 offers within 40 cycles
          recent.push_back(cycle + 1);
          while (recent[0] <= cycle + 1 - 40) void'(recent.pop_front());
          if (recent.size() == 12) iso_bursts[h]++;
        end else begin
          skipped++;
        end
      end
      if (cycle > stop + 100000) begin
        tb_fail($sformatf("host %0d: %0d offered reads never answered", h, tags.size()));
        break;
      end
      @(posedge clk);
    end
    if (skipped != 0) tb_fail($sformatf("host %0d: %0d offers found no tag", h, skipped));
  endtask

  // Run hosts 1 and up for one phase
  task automatic iso_light_phase(longint cycles, output int p99[MaxHosts],
                                 output int samples[MaxHosts]);
    for (int h = 1; h < int'(NUM_HOSTS); h++) begin
      iso_latency[h].delete();
      iso_credit_wait[h].delete();
      iso_open_at_offer[h].delete();
      iso_bursts[h] = 0;
    end
    fork
      begin
        for (int h = 1; h < int'(NUM_HOSTS); h++) begin
          fork
            automatic int hh = h;
            iso_offer_reads(hh, 200, cycles);
          join_none
        end
        wait fork;
      end
    join
    for (int h = 1; h < int'(NUM_HOSTS); h++) begin
      p99[h] = qr_percentile(iso_latency[h], 99);
      samples[h] = iso_latency[h].size();
      if ($test$plusargs("ISO_DETAIL")) begin
        foreach (iso_latency[h][i]) begin
          if (iso_latency[h][i] >= p99[h]) begin
            $display("[%0d] host %0d slow read: %0d cycles, %0d waiting for a REQ credit, %0d reads of the host open at its offer",
                     cycle, h, iso_latency[h][i], iso_credit_wait[h][i], iso_open_at_offer[h][i]);
          end
        end
      end
    end
  endtask

  // Set up the port and the hosts
  task automatic iso_setup();
    media_all(40, 40, 0, 1'b1);
    bring_up();
    qr_regions_one_home();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      hosts[h].max_in_flight = 256;
      hosts[h].send_on_credit = 1'b1;
      host_credits(h, 64, 64, 64);
    end
  endtask

  // Start and stop the flood of host 0
  task automatic iso_flood_start();
    stream_stop = 1'b0;
    fork
      qr_flood_reads(0);
    join_none
  endtask

  task automatic iso_flood_stop();
    stream_stop = 1'b1;
    wait fork;
    hosts_wait_idle();
  endtask

  // Check the QoS registers of home sharing at their reset values
  task automatic iso_check_reset_shares();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      qr_expect_reg(RegTrackerQuota + 16'(4 * h), model.tracker_quota[h], '1,
                    $sformatf("TRACKER_QUOTA[%0d]", h));
      qr_expect_reg(RegRbufQuota + 16'(4 * h), model.rbuf_quota[h], '1,
                    $sformatf("RBUF_QUOTA[%0d]", h));
      qr_expect_reg(RegTrackerReserve + 16'(4 * h), model.tracker_reserve[h], '1,
                    $sformatf("TRACKER_RESERVE[%0d]", h));
      qr_expect_reg(RegRbufReserve + 16'(4 * h), model.rbuf_reserve[h], '1,
                    $sformatf("RBUF_RESERVE[%0d]", h));
    end
    $display("[%0d] reset shares: tracker quota %0d reserve %0d, read-buffer quota %0d reserve %0d",
             cycle, model.tracker_quota[0], model.tracker_reserve[0], model.rbuf_quota[0],
             model.rbuf_reserve[0]);
  endtask

task automatic test_qos_isolation_sweep();
  int          stimuli = 10;
  longint      cycles = 4000;
  real         worst = 0.0;
  string       worst_text = "none";
  int          misses = 0;
  longint      flood_lines;
  longint      flood_start;
  int          bursts = 0;

  if (NUM_HOSTS < 2) begin
    tb_fail("the isolation sweep needs at least two hosts");
    return;
  end
  void'($value$plusargs("STIMULI=%d", stimuli));
  u_watchdog.set_limit(longint'(stimuli) * 40000 + 100000);
  iso_setup();
  iso_check_reset_shares();

  for (int s = 0; s < stimuli; s++) begin
    int idle_p99[MaxHosts];
    int idle_samples[MaxHosts];
    int load_p99[MaxHosts];
    int load_samples[MaxHosts];

    // Light hosts alone
    $display("[%0d] stimulus %0d of %0d: light hosts alone", cycle, s, stimuli);
    iso_light_phase(cycles, idle_p99, idle_samples);
    hosts_wait_idle();

    // Measure beside the flood
    $display("[%0d] stimulus %0d: light hosts beside host 0 flooding", cycle, s);
    iso_flood_start();
    wait_cycles(1000);
    flood_start = hosts[0].drs_seen;
    iso_light_phase(cycles, load_p99, load_samples);
    flood_lines = hosts[0].drs_seen - flood_start;
    iso_flood_stop();

    // Compare each light host
    for (int h = 1; h < int'(NUM_HOSTS); h++) begin
      real   ratio = (idle_p99[h] == 0) ? 99.0 : real'(load_p99[h]) / real'(idle_p99[h]);
      string text = $sformatf("stimulus %0d host %0d: p99 %0d alone (%0d reads), %0d beside the flood (%0d reads, %0d bursts of 12 in 40 cycles), ratio %0.2f",
                              s, h, idle_p99[h], idle_samples[h], load_p99[h], load_samples[h],
                              iso_bursts[h], ratio);
      bursts += iso_bursts[h];
      $display("[%0d] %s", cycle, text);
      if (ratio > worst) begin
        worst = ratio;
        worst_text = text;
      end
      if (ratio > IsoLimit) begin
        misses++;
        tb_fail($sformatf("%s, over %0.2f", text, IsoLimit));
      end
    end
    $display("[%0d] stimulus %0d: host 0 read %0d lines while the light hosts ran", cycle, s,
             flood_lines);
  end

  // Report the worst stimulus
  $display("[%0d] worst of %0d stimuli: %s", cycle, stimuli, worst_text);
  $display("[%0d] %0d bursts of 12 reads within 40 cycles beside the flood", cycle, bursts);
  measure("isolation_sweep_worst_ratio",
          $sformatf("ratio=%0.2f over %0d stimuli, %0d light hosts over the limit", worst,
                    stimuli, misses), "<=1.50", worst <= IsoLimit);
endtask

  // Pace a host at one read per period until told to stop
  bit iso_pace_on[MaxHosts];
  int iso_paced_tags[MaxHosts][$];

  task automatic iso_pace(int h, int unsigned period);
    lpc_host_state st = hosts[h];
    iso_paced_tags[h].delete();
    while (iso_pace_on[h]) begin
      int tag;
      host_read(h, st.random_addr(), META_NC, tag);
      iso_paced_tags[h].push_back(tag);
      if (iso_paced_tags[h].size() > 64) void'(iso_paced_tags[h].pop_front());
      wait_cycles(int'(period));
    end
  endtask

  // Line of an open paced read
  function automatic bit iso_paced_line(int h, hpa_line_t addr);
    foreach (iso_paced_tags[h][i]) begin
      int tag = iso_paced_tags[h][i];
      if (!hosts[h].done[tag] && hosts[h].tag_addr[tag] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Send a burst of reads from host h after a paced lead-in, and return the
  // worst latency of the burst and its reads held by each host at the start
  task automatic iso_burst(input int h, input int unsigned count, input int unsigned spacing,
                           output int worst, output int held[MaxHosts]);
    lpc_host_state st = hosts[h];
    int            tags[$];
    longint        offered[$];
    hpa_line_t     lines[$];

    for (int k = 1; k < int'(NUM_HOSTS); k++) iso_pace_on[k] = 1'b1;
    fork
      // Pace the other light hosts and the lead-in of host h
      begin
        for (int k = 1; k < int'(NUM_HOSTS); k++) begin
          fork
            automatic int kk = k;
            iso_pace(kk, 6);
          join_none
        end
        wait fork;
      end

      // Burst on lines that host h does not read
      begin
        wait_cycles(400);
        iso_pace_on[h] = 1'b0;
        for (int k = 0; k < int'(NUM_HOSTS); k++) held[k] = int'(hosts[k].in_flight);
        for (int n = 0; n < int'(count); n++) begin
          hpa_line_t addr;
          int        tag;
          bit        clash;
          do begin
            addr = st.random_addr();
            clash = iso_paced_line(h, addr);
            foreach (lines[i]) if (lines[i] == addr) clash = 1'b1;
          end while (clash);
          host_read(h, addr, META_NC, tag);
          tags.push_back(tag);
          offered.push_back(cycle + 1);
          lines.push_back(addr);
          wait_cycles(int'(spacing));
        end

        // Collect the burst
        for (int waited = 0; waited < 20000; waited++) begin
          bit open = 1'b0;
          foreach (tags[i]) if (!st.done[tags[i]]) open = 1'b1;
          if (!open) break;
          @(posedge clk);
        end
        for (int k = 0; k < MaxHosts; k++) iso_pace_on[k] = 1'b0;
      end
    join

    // Time each read of the burst
    worst = 0;
    foreach (tags[i]) begin
      int     latency = int'(st.rsp_cycle[tags[i]] - offered[i]);
      int     port;
      longint line;
      int     ar_gap = -1;
      if (!st.done[tags[i]]) begin
        tb_fail($sformatf("host %0d: burst read %0d never answered", h, i));
        continue;
      end
      qr_locate(h, lines[i], port, line);
      foreach (qr_ar_line[0][k]) begin
        if (qr_ar_line[0][k] == line && qr_ar_cycle[0][k] >= offered[i]) begin
          ar_gap = int'(qr_ar_cycle[0][k] - offered[i]);
          break;
        end
      end
      $display("[%0d] burst read %0d: offer to AR %0d cycles, offer to DRS %0d cycles", cycle,
               i, ar_gap, latency);
      if (latency > worst) worst = latency;
    end
  endtask

task automatic test_qos_isolation_burst();
  int burst_host;
  int idle_worst;
  int load_worst;
  int idle_held[MaxHosts];
  int load_held[MaxHosts];
  real ratio;

  if (NUM_HOSTS < 4) begin
    tb_fail("the isolation burst needs four hosts");
    return;
  end
  burst_host = int'(NUM_HOSTS) - 1;
  u_watchdog.set_limit(100000);
  iso_setup();
  iso_check_reset_shares();
  qr_scrub_watch_start();

  // Burst with the flood idle
  $display("[%0d] burst of 12 reads of host %0d beside paced hosts, flood idle", cycle,
           burst_host);
  iso_burst(burst_host, 12, 3, idle_worst, idle_held);
  hosts_wait_idle();

  // Burst beside the flood
  $display("[%0d] the same burst beside host 0 flooding", cycle);
  iso_flood_start();
  wait_cycles(1000);
  iso_burst(burst_host, 12, 3, load_worst, load_held);
  iso_flood_stop();

  // Compare the worst reads of the burst
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    $display("[%0d] host %0d held %0d reads at the burst alone and %0d beside the flood", cycle,
             h, idle_held[h], load_held[h]);
  end
  ratio = (idle_worst == 0) ? 99.0 : real'(load_worst) / real'(idle_worst);
  measure("isolation_burst_ratio",
          $sformatf("ratio=%0.2f (worst read of the burst %0d/%0d cycles)", ratio, load_worst,
                    idle_worst), "<=1.50", ratio <= IsoLimit);
endtask
