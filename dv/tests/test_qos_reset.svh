// Reset with active regulators

  task automatic test_qos_reset();
    logic [31:0]      unused;
    bit               slverr;
    bit               ok;
    host_req_t        probe;
    longint           rise_cycle;
    longint unsigned  start;
    logic [DataW-1:0] data;
    bit               poison;
    int               tags[$];

    if (!FEATURE_QOS_REG) begin
      tb_fail("the QoS reset test needs a build with regulators");
      return;
    end
    u_watchdog.set_limit(200000);
    media_all(20, 60, 0, 1'b1);
    setup_default();

    // Reset under regulation
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      qos_regulate(h, 32'h4000, 2);
      cfg_write(RegTrackerQuota + 16'(4 * h), 32'd6);
      cfg_write(RegWeightBase + 16'(4 * h), 32'(h + 2));
      hosts[h].max_in_flight = 128;
      host_mix(h, 2, 1, 1);
    end
    stream_stop = 1'b0;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      fork
        automatic int hh = h;
        host_stream(hh, 0);
      join_none
    end
    wait_cycles($urandom_range(800, 1500));
    $display("[%0d] reset with every regulator active", cycle);
    fork
      reset_dut();
    join_none
    @(negedge rst_n);
    stream_stop = 1'b1;
    @(posedge rst_n);
    rise_cycle = cycle;

    // Program host 0's regulator to rate 0 and a bucket of one line in the first cycles
    // after reset, before its initial credits come back
    u_apb.gap_max = 0;
    u_apb.transfer(1'b1, RegRegRate, 32'h0, 4'hF, unused, slverr, ok);
    tb_check(ok && !slverr, "REG_RATE write in the first cycle after reset failed");
    u_apb.transfer(1'b1, RegRegControl, 32'h0000_0101, 4'hF, unused, slverr, ok);
    tb_check(ok && !slverr, "REG_CONTROL write right after reset failed");
    u_apb.gap_max = 2;
    $display("[%0d] host 0 regulated to rate 0 %0d cycles after rst_n rose", cycle,
             cycle - rise_cycle);
    wait fork;

    // Queue a probe per host
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      probe.opcode = OP_RD;
      probe.meta = META_NC;
      probe.addr = hpa_line_t'(64'h4_0000_0000 >> LineOffsetW);
      probe.tag = TagW'(h + 1);
      probe.mask = '0;
      probe.data = '0;
      hosts[h].claim_tag(h + 1);
      hosts[h].push(probe, 1'b1, 1'b0);
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      bit probe_ok;
      host_wait(h, h + 1, data, poison, probe_ok);
      tb_check(probe_ok && poison && data === '0,
               $sformatf("host %0d: first read after reset not a decode miss", h));
    end
    wait_cycles(2 * REQ_CREDITS + 20);

    // Credits after the reset
    tb_check(hosts[0].req_credits_held == 0,
             $sformatf("host 0 at rate 0 holds %0d credits after reset, expected 0",
                       hosts[0].req_credits_held));
    for (int h = 1; h < int'(NUM_HOSTS); h++) begin
      tb_check(hosts[h].req_credits_held == REQ_CREDITS,
               $sformatf("host %0d holds %0d credits after reset, expected %0d", h,
                         hosts[h].req_credits_held, REQ_CREDITS));
    end

    // QoS reset values
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      qr_expect_reg(RegWeightBase + 16'(4 * h), 32'h1, '1, "WEIGHT after reset");
      qr_expect_reg(RegTrackerQuota + 16'(4 * h), model.tracker_quota[h], '1,
                    "TRACKER_QUOTA after reset");
      qr_expect_reg(RegRbufQuota + 16'(4 * h), model.rbuf_quota[h], '1,
                    "RBUF_QUOTA after reset");
      if (h != 0) begin
        qr_expect_reg(RegRegRate + 16'(4 * h), 32'h0001_0000, '1, "REG_RATE after reset");
        qr_expect_reg(RegRegControl + 16'(4 * h), 32'h0000_1000, '1, "REG_CONTROL after reset");
      end
    end

    // Clear ENABLE
    qos_unregulate(0);
    wait_cycles(REQ_CREDITS + 8);
    tb_check(hosts[0].req_credits_held == REQ_CREDITS,
             $sformatf("host 0 holds %0d credits after its regulator was disabled",
                       hosts[0].req_credits_held));
    media_all(40, 40, 0, 1'b1);
    setup_default();
    stream_stop = 1'b0;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      hosts[h].max_in_flight = 256;
      host_mix(h, 1, 0, 0);
      fork
        automatic int hh = h;
        host_stream(hh, 0);
      join_none
    end
    wait_cycles(300);
    start = hosts[0].sent;
    wait_cycles(2000);
    $display("[%0d] host 0 sent %0d requests in 2000 cycles after reset", cycle,
             hosts[0].sent - start);
    tb_check(hosts[0].sent - start >= 1600,
             $sformatf("host 0 sent %0d requests in 2000 cycles with reset settings",
                       hosts[0].sent - start));
    stream_stop = 1'b1;
    wait fork;
    hosts_wait_idle();
  endtask
