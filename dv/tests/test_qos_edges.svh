// Regulator and quota edges

  // Credits in a window
  function automatic longint unsigned qos_credits(int h, int first, int length);
    longint unsigned prior = (first == 0) ? 0 : qr_credit_sum[h][first-1];
    return qr_credit_sum[h][first+length-1] - prior;
  endfunction

  // Check the specification's bound on credits over every window of a length that starts
  // in [first, last]: at most max(burst, 1) + 1 from length x rate
  function automatic void qos_check_credit_bound(int h, string what, int first, int last,
                                                 int length, logic [31:0] rate,
                                                 int unsigned burst);
    real target = real'(length) * real'(rate) / 65536.0;
    real bound = real'(((burst == 0) ? 1 : burst) + 1);
    real worst = 0.0;
    for (int start = first; start <= last; start++) begin
      real diff = real'(qos_credits(h, start, length)) - target;
      if (diff < 0.0) diff = -diff;
      if (diff > worst) worst = diff;
    end
    $display("[%0d] %s: credits within %0.2f of %0.1f per %0d cycles, bound %0.0f", cycle, what,
             worst, target, length, bound);
    tb_check(worst <= bound, $sformatf("%s: credits %0.2f from %0.1f per %0d cycles, over the bound %0.0f",
                                       what, worst, target, length, bound));
  endfunction

  // Peak reads at media
  task automatic qos_max_reads_out(input int m, input int cycles, output int unsigned high);
    high = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (medias[m].reads_out > high) high = medias[m].reads_out;
    end
  endtask

  // Rate 0 and one line
  task automatic qos_edge_rates();
    longint unsigned start;
    longint unsigned free_run;
    longint unsigned full_rate;
    longint unsigned stopped;
    int              span = 2000;

    $display("[%0d] rate 0 and a rate of one line per cycle", cycle);
    stream_stop = 1'b0;
    fork
      host_stream(0, 0);
    join_none
    wait_cycles(300);
    start = hosts[0].sent;
    wait_cycles(span);
    free_run = hosts[0].sent - start;

    qos_regulate(0, 32'h0, 8);
    wait_cycles(300);
    start = hosts[0].sent;
    wait_cycles(span);
    stopped = hosts[0].sent - start;
    tb_check(stopped == 0, $sformatf("rate 0: host 0 sent %0d requests in %0d cycles", stopped,
                                     span));
    tb_check(hosts[0].req_credits_held == 0,
             $sformatf("rate 0: host 0 holds %0d credits", hosts[0].req_credits_held));

    cfg_write(RegRegRate, 32'h0001_0000);
    wait_cycles(300);
    start = hosts[0].sent;
    wait_cycles(span);
    full_rate = hosts[0].sent - start;
    $display("[%0d] host 0: %0d requests unregulated, %0d at rate 0, %0d at one line per cycle, in %0d cycles",
             cycle, free_run, stopped, full_rate, span);
    tb_check(full_rate + 20 >= free_run,
             $sformatf("one line per cycle: %0d requests against %0d without the regulator",
                       full_rate, free_run));

    // Rate above one line
    cfg_write(RegRegRate, 32'h0003_0000);
    qr_expect_reg(RegRegRate, 32'h0001_0000, '1, "REG_RATE written above one line");
    stream_stop = 1'b1;
    wait fork;
    qos_unregulate(0);
    hosts_wait_idle();
  endtask

  // Credits after an idle time
  task automatic qos_edge_burst(input int unsigned burst);
    logic [31:0]     rate = 32'h1000;
    int              span = 640;
    int              tags[$];
    int unsigned     held;
    longint unsigned expected;
    longint unsigned seen;

    qos_regulate(1, rate, burst);
    wait_cycles(200);
    held = hosts[1].req_credits_held;
    qr_record_start();
    for (int i = 0; i < 80; i++) begin
      int tag;
      host_read(1, hosts[1].random_addr(), META_NC, tag);
      tags.push_back(tag);
    end
    wait_cycles(span + 4);
    qr_record = 1'b0;
    seen = qos_reqs(1, 0, span);
    expected = held + ((burst == 0) ? 1 : burst) + (longint'(span) * rate) / 65536;
    $display("[%0d] burst %0d: %0d requests in %0d cycles from %0d credits held, expected %0d",
             cycle, burst, seen, span, held, expected);
    tb_check(seen + 2 >= expected && seen <= expected + 1,
             $sformatf("burst %0d: %0d requests in %0d cycles, expected %0d", burst, seen, span,
                       expected));
    qos_unregulate(1);
    hosts_wait_idle();
  endtask

  // Rate changed under traffic
  task automatic qos_edge_rate_change();
    logic [31:0] rates[3] = '{32'h3333, 32'h8000, 32'h0CCD};
    int          phase_cycles = 4000;
    int          length = 1000;
    int          marks[3];

    $display("[%0d] rate changes under traffic", cycle);
    stream_stop = 1'b0;
    qos_regulate(2, rates[0], 4);
    fork
      host_stream(2, 0);
    join_none
    wait_cycles(200);
    qr_record_start();
    for (int i = 0; i < 3; i++) begin
      if (i != 0) cfg_write(RegRegRate + 16'(8), rates[i]);
      marks[i] = qr_credit_sum[2].size();
      wait_cycles(phase_cycles);
    end
    qr_record = 1'b0;
    stream_stop = 1'b1;
    for (int i = 0; i < 3; i++) begin
      qos_check_credit_bound(2, $sformatf("rate 0x%05h", rates[i]), marks[i] + 4,
                             marks[i] + phase_cycles - length - 4, length, rates[i], 4);
    end
    wait fork;
    qos_unregulate(2);
    hosts_wait_idle();
  endtask

  // Quotas changed under traffic
  task automatic qos_edge_quota_change();
    int unsigned     high;
    longint unsigned saved_base[$] = hosts[0].region_base;
    longint unsigned saved_lines[$] = hosts[0].region_lines;
    int unsigned     quota = model.tracker_quota[0];
    int unsigned     rbuf_quota = model.rbuf_quota[0];

    $display("[%0d] quota changes under traffic", cycle);
    qr_region_on_port(0, 1, 0, 8, 2, 64'h10_0000_0000);
    hosts[0].region_base.delete();
    hosts[0].region_lines.delete();
    hosts[0].region_base.push_back(64'h10_0000_0000 >> LineOffsetW);
    hosts[0].region_lines.push_back((2 * EXTENT_BYTES) >> LineOffsetW);
    media_latency(0, 120, 120);
    stream_stop = 1'b0;
    fork
      qr_flood_reads(0);
    join_none
    wait_cycles(400);
    qos_max_reads_out(0, 1000, high);
    $display("[%0d] reset quotas: up to %0d reads at media", cycle, high);
    tb_check(high <= quota, $sformatf("reset quota %0d: %0d reads at media", quota, high));

    cfg_write(RegTrackerQuota, 32'd8);
    wait_cycles(400);
    qos_max_reads_out(0, 1000, high);
    $display("[%0d] tracker quota 8: up to %0d reads at media", cycle, high);
    tb_check(high <= 8 && high >= 4, $sformatf("tracker quota 8: up to %0d reads at media", high));

    cfg_write(RegTrackerQuota, 32'd0);
    wait_cycles(400);
    qos_max_reads_out(0, 1000, high);
    $display("[%0d] tracker quota 0: up to %0d reads at media", cycle, high);
    tb_check(high == 1, $sformatf("tracker quota 0 (counts as 1): up to %0d reads at media",
                                  high));

    cfg_write(RegTrackerQuota, 32'(quota));
    cfg_write(RegRbufQuota, 32'd4);
    wait_cycles(400);
    qos_max_reads_out(0, 1000, high);
    $display("[%0d] read-buffer quota 4: up to %0d reads at media", cycle, high);
    tb_check(high <= 4 && high >= 2, $sformatf("read-buffer quota 4: up to %0d reads at media",
                                               high));

    cfg_write(RegRbufQuota, 32'(rbuf_quota));
    wait_cycles(400);
    qos_max_reads_out(0, 1000, high);
    $display("[%0d] quotas back at reset: up to %0d reads at media", cycle, high);
    tb_check(high > 8 && high <= quota && high <= rbuf_quota,
             $sformatf("quotas raised again: up to %0d reads at media", high));
    stream_stop = 1'b1;
    wait fork;
    hosts_wait_idle();
    media_latency(0, 40, 40);
    hosts[0].region_base = saved_base;
    hosts[0].region_lines = saved_lines;
  endtask

  task automatic test_qos_edges();
    if (!FEATURE_QOS_REG || NUM_HOSTS < 3) begin
      tb_fail("the QoS edge test needs regulators and three hosts");
      return;
    end
    u_watchdog.set_limit(200000);
    media_all(40, 40, 0, 1'b1);
    setup_default();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      hosts[h].max_in_flight = 256;
      host_mix(h, 1, 0, 0);
    end
    qos_edge_rates();
    qos_edge_burst(1);
    qos_edge_burst(8);
    qos_edge_rate_change();
    qos_edge_quota_change();
  endtask
