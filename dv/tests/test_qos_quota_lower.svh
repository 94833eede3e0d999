// Quotas lowered under traffic

task automatic test_qos_quota_lower();
  int unsigned lowered_quota = 4;
  int unsigned lowered_reserve = 2;
  int          port = 0;
  longint      cycles = 2000;
  int unsigned limit = qh_limit(QhDepth);
  int unsigned entries = HOME_ENTRIES;
  int unsigned quota = model.tracker_quota[0];
  int unsigned rbuf_quota = model.rbuf_quota[0];
  int unsigned reserve = model.tracker_reserve[0];
  int unsigned rbuf_reserve = model.rbuf_reserve[0];
  int unsigned reserves = 0;
  int unsigned rbuf_reserves = 0;
  int unsigned taken;
  int unsigned taken_rbuf;
  int unsigned ars_stopped;
  int unsigned ars_held;
  int          earlier[$];
  longint      drained_at = -1;
  int unsigned high;
  string       phases[3] = '{"port 0 stopped", "after the lowering",
                             "after host 0 returns its credits"};

  if (NUM_HOSTS < 2) begin
    tb_fail("the quota lowering test needs at least two hosts");
    return;
  end

  // Home 0 takes reads of host 0 up to its quota or its reserve and the whole pool,
  // whichever is less, since the other hosts hold nothing there. The shares are the
  // reset values of the model's registers.
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    reserves += model.tracker_reserve[h];
    rbuf_reserves += model.rbuf_reserve[h];
  end
  taken = reserve + entries - reserves;
  if (taken > quota) taken = quota;
  taken_rbuf = rbuf_reserve + READ_BUF_SLOTS - rbuf_reserves;
  if (taken_rbuf > rbuf_quota) taken_rbuf = rbuf_quota;
  if (taken_rbuf < taken) taken = taken_rbuf;

  u_watchdog.set_limit(200000);
  media_all(QhLatency, QhLatency, 0, 1'b1);
  setup_default();
  hosts[0].max_in_flight = 1024;
  qh_watch_start();

  // Hold credits, stop port 0
  medias[port].freeze_ar = 1'b1;
  stream_stop = 1'b0;
  qh_hold(0, 1'b1);
  fork
    qh_backlog(0, 0);
  join_none
  qh_wait_stuck(0, 0, 20000);

  for (int phase = 0; phase < 3; phase++) begin
    // Lower the host 0 shares
    if (phase == 1) begin
      for (int t = 0; t < NumTags; t++) begin
        if (hosts[0].expect_count[t] > 0) earlier.push_back(t);
      end
      $display("[%0d] host 0 quotas lowered to %0d and reserves to %0d, with %0d requests open",
               cycle, lowered_quota, lowered_reserve, earlier.size());
      cfg_write(RegTrackerQuota, lowered_quota);
      cfg_write(RegRbufQuota, lowered_quota);
      cfg_write(RegTrackerReserve, lowered_reserve);
      cfg_write(RegRbufReserve, lowered_reserve);
      ars_stopped = qh_ars[0][port];
      medias[port].freeze_ar = 1'b0;
    end

    // Return host 0's credits, which keeps its backlog going at the lowered quota, and
    // note when its requests from before the lowering have all completed
    if (phase == 2) begin
      ars_held = qh_ars[0][port] - ars_stopped;
      $display("[%0d] host 0: %0d reads reached AR at port %0d after the lowering, %0d taken by its home",
               cycle, ars_held, port, taken);
      tb_check(ars_held == taken,
               $sformatf("host 0: %0d reads reached AR at port %0d while it held its credits after the lowering, not the %0d that its home had taken",
                         ars_held, port, taken));
      $display("[%0d] host 0 returns its credits", cycle);
      qh_hold(0, 1'b0);
      fork
        while (drained_at < 0 && !stream_stop) begin
          while (earlier.size() != 0 && hosts[0].expect_count[earlier[0]] == 0) begin
            void'(earlier.pop_front());
          end
          if (earlier.size() == 0) begin
            drained_at = cycle;
            qh_clear_max();
          end
          @(posedge clk);
        end
      join_none
    end

    // Other hosts complete
    fork
      begin
        for (int h = 1; h < int'(NUM_HOSTS); h++) begin
          fork
            automatic int hh = h;
            begin
              qh_flow_t result;
              qh_flow(hh, cycles, QhDepth, limit, phases[phase], result,
                      (phase == 0) ? port : -1);
            end
          join_none
        end
        wait fork;
      end
    join
  end

  // Early requests complete
  tb_check(drained_at >= 0, $sformatf("host 0: requests from before the lowering still open at cycle %0d",
                                      cycle));
  high = qh_host_reads_max(0);
  $display("[%0d] host 0: requests open at the lowering all answered by cycle %0d, then at most %0d reads at one media port",
           cycle, drained_at, high);
  tb_check(drained_at < 0 || high <= lowered_quota,
           $sformatf("host 0: %0d reads at one media port after its earlier requests drained, over the lowered tracker quota %0d",
                     high, lowered_quota));

  // Restore settings and drain
  cfg_write(RegTrackerReserve, reserve);
  cfg_write(RegRbufReserve, rbuf_reserve);
  cfg_write(RegTrackerQuota, quota);
  cfg_write(RegRbufQuota, rbuf_quota);
  wait_cycles(500);
  stream_stop = 1'b1;
  wait fork;
  hosts_wait_idle(200000);
  qh_watch = 1'b0;
  qh_check_no_poison();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    tb_check(hosts[h].ndr_seen + hosts[h].drs_seen == hosts[h].issued,
             $sformatf("host %0d: %0d responses to %0d requests", h,
                       hosts[h].ndr_seen + hosts[h].drs_seen, hosts[h].issued));
  end
endtask
