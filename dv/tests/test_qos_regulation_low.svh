// Regulated request rates below 5%

  // Cycle of a request count
  function automatic int qos_after_request(int h, longint unsigned count);
    for (int i = 0; i < qr_req_sum[h].size(); i++) begin
      if (qr_req_sum[h][i] >= count) return i + 1;
    end
    return -1;
  endfunction

  task automatic test_qos_regulation_low();
    logic [31:0] rates[4] = '{32'h00DB, 32'h0100, 32'h0290, 32'h0800};
    int unsigned bursts[4] = '{255, 0, 8, 32};
    logic [31:0] host_rate[MaxHosts];
    int unsigned host_burst[MaxHosts];
    int          window = 10000;
    int          record_cycles = 34000;
    bit          burst_first = $test$plusargs("BURST_BEFORE_ENABLE");

    if (!FEATURE_QOS_REG) begin
      tb_fail("the regulation test needs a build with regulators");
      return;
    end
    u_watchdog.set_limit(200000);
    media_all(40, 40, 0, 1'b1);
    setup_default();

    // Pair rates and bursts
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      host_rate[h] = rates[h % 4];
      host_burst[h] = bursts[(h + h / 4) % 4];
      hosts[h].max_in_flight = 256;
      host_mix(h, 2, 1, 0);
    end

    // Enable every regulator while the hosts are idle, so every request of the record
    // comes after the write that set ENABLE. With +BURST_BEFORE_ENABLE the burst is
    // written first with ENABLE still 0.
    hosts_wait_idle();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      if (burst_first) begin
        cfg_write(RegRegControl + 16'(4 * h), 32'(8'(host_burst[h])) << RegControlBurstShift);
      end
      qos_regulate(h, host_rate[h], host_burst[h]);
      $display("[%0d] host %0d: rate 0x%04h, burst %0d", cycle, h, host_rate[h], host_burst[h]);
    end
    qr_record_start();

    // Keep every queue full
    stream_stop = 1'b0;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      fork
        automatic int hh = h;
        host_stream(hh, 0);
      join_none
    end
    for (int part = 0; part < record_cycles / window; part++) begin
      wait_cycles(window);
      $display("[%0d] %0d of %0d cycles recorded", cycle, (part + 1) * window, record_cycles);
    end
    wait_cycles(record_cycles % window);
    qr_record = 1'b0;
    stream_stop = 1'b1;
    wait fork;

    // Check the whole record
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      longint unsigned credits = qr_credit_sum[h][record_cycles-1];
      real             expected = real'((host_burst[h] == 0) ? 1 : host_burst[h]) +
                                  real'(record_cycles) * real'(host_rate[h]) / 65536.0;
      $display("[%0d] host %0d: %0d credits, %0d requests, %0d of them in the first 1000 cycles",
               cycle, h, credits, qr_req_sum[h][record_cycles-1], qos_reqs(h, 0, 1000));
      $display("[%0d] host %0d: %0.1f credits expected in %0d cycles", cycle, h, expected,
               record_cycles);
      tb_check(real'(credits) + 2.0 >= expected && real'(credits) <= expected + 1.0,
               $sformatf("host %0d: %0d credits in %0d cycles, expected %0.1f", h, credits,
                         record_cycles, expected));
    end

    // Check the later windows
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      longint unsigned spent = REQ_CREDITS + ((host_burst[h] == 0) ? 1 : host_burst[h]);
      int              first = qos_after_request(h, spent);
      int              last = record_cycles - window;
      if (first < 0) begin
        tb_fail($sformatf("host %0d: %0d requests in the record, not the %0d that spend the bucket",
                          h, qr_req_sum[h][record_cycles-1], spent));
        continue;
      end
      $display("[%0d] host %0d: request %0d sent by record cycle %0d, windows from %0d to %0d",
               cycle, h, spent, first - 1, first, last);
      if (last - first < 2 * window) begin
        tb_fail($sformatf("host %0d: the record holds fewer than three windows after request %0d",
                          h, spent));
        continue;
      end
      qos_check_windows(h, $sformatf("regulated_rate_0x%04h_burst%0d_host%0d", host_rate[h],
                                     host_burst[h], h),
                        first, last, window, real'(host_rate[h]) / 65536.0, 0.03);
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) qos_unregulate(h);
    hosts_wait_idle();
  endtask
