// Regulated request rates

  // Enable a regulator
  task automatic qos_regulate(input int h, input logic [31:0] rate, input int unsigned burst);
    cfg_write(RegRegRate + 16'(4 * h), rate);
    cfg_write(RegRegControl + 16'(4 * h),
              (32'(8'(burst)) << RegControlBurstShift) | RegControlEnable);
  endtask

  task automatic qos_unregulate(input int h);
    cfg_write(RegRegControl + 16'(4 * h), RegControlReset);
  endtask

  // REQ transfers in a window
  function automatic longint unsigned qos_reqs(int h, int first, int length);
    longint unsigned prior = (first == 0) ? 0 : qr_req_sum[h][first-1];
    return qr_req_sum[h][first+length-1] - prior;
  endfunction

  // Check every window of a length that starts in [first, last] against a rate and a
  // relative tolerance, and print the extremes beside the requirement
  function automatic void qos_check_windows(int h, string name, int first, int last,
                                            int length, real rate, real tolerance);
    longint unsigned low = '1;
    longint unsigned high = 0;
    int              low_start = first;
    int              high_start = first;
    real             target = rate * real'(length);
    real             low_rate;
    real             high_rate;
    real             worst;
    if (last < first) begin
      tb_fail($sformatf("%s: no window of %0d cycles to check", name, length));
      return;
    end
    for (int start = first; start <= last; start++) begin
      longint unsigned count = qos_reqs(h, start, length);
      if (count < low) begin
        low = count;
        low_start = start;
      end
      if (count > high) begin
        high = count;
        high_start = start;
      end
    end
    low_rate = real'(low) / real'(length);
    high_rate = real'(high) / real'(length);
    worst = (rate - low_rate > high_rate - rate) ? rate - low_rate : high_rate - rate;
    measure(name,
            $sformatf({"worst=%0.2f%% (rate %0.4f to %0.4f over %0d windows, programmed %0.4f, ",
                       "%0d to %0d lines against %0.2f, worst window from record cycle %0d)"},
                      100.0 * worst / rate, low_rate, high_rate, last - first + 1, rate, low,
                      high, target,
                      (rate - low_rate > high_rate - rate) ? low_start : high_start),
            $sformatf("<=%0.0f%%", tolerance * 100.0), worst <= tolerance * rate);
    if (low_rate < 0.0 || target < 0.0) tb_fail("negative rate");
  endfunction

  task automatic test_qos_regulation();
    real         fractions[4] = '{0.05, 0.20, 0.50, 0.90};
    logic [31:0] rates[4];
    int          window = 10000;
    int          record_cycles = 22000;

    if (!FEATURE_QOS_REG) begin
      tb_fail("the regulation test needs a build with regulators");
      return;
    end
    u_watchdog.set_limit(200000);
    media_all(40, 40, 0, 1'b1);
    setup_default();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      int f = h % 4;
      rates[f] = 32'($rtoi(fractions[f] * 65536.0 + 0.5));
      qos_regulate(h, rates[f], 8);
      hosts[h].max_in_flight = 256;
      host_mix(h, 2, 1, 0);
    end

    // Keep every queue full
    stream_stop = 1'b0;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      fork
        automatic int hh = h;
        host_stream(hh, 0);
      join_none
    end
    wait_cycles(1000);
    $display("[%0d] qos_regulation: %0d regulated streams running, recording %0d cycles", cycle,
             NUM_HOSTS, record_cycles);
    qr_record_start();
    wait_cycles(record_cycles);
    qr_record = 1'b0;
    stream_stop = 1'b1;
    wait fork;
    $display("[%0d] qos_regulation: streams stopped, checking windows of %0d cycles", cycle,
             window);
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      int f = h % 4;
      qos_check_windows(h, $sformatf("regulated_rate_%0.0fpct_host%0d", fractions[f] * 100.0, h),
                        0, record_cycles - window, window, real'(rates[f]) / 65536.0, 0.03);
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) qos_unregulate(h);
    hosts_wait_idle();
  endtask
