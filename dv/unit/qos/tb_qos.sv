// QoS testbench

module tb_qos
  import lpc_pkg::*;
#(
  parameter int unsigned REQ_CREDITS     = 16,
  parameter int unsigned NUM_HOSTS       = 4,
  parameter int unsigned NUM_MEDIA       = 8,
  parameter int unsigned TRACKER_ENTRIES = 512,
  parameter int unsigned READ_BUF_SLOTS  = 64,
  parameter bit          FEATURE_QOS_REG = 1'b1
);

  localparam int unsigned HomeEntries    = home_entries(TRACKER_ENTRIES, NUM_MEDIA);
  localparam int unsigned ReqCountW      = $clog2(REQ_CREDITS + 1);
  localparam int unsigned QueueEntries   = HomeEntries + EvictEntries + BiReqSlots;
  localparam int unsigned CountW         = $clog2(HomeEntries + 1);
  localparam int unsigned QueuedW        = $clog2(QueueEntries + 1);
  localparam int unsigned EntryW         = $clog2(HomeEntries);
  localparam int unsigned OneLine        = 65536;
  localparam int unsigned Window         = 10000;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned MaxErrors      = 10;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR watchdog: no end after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Devices under test
  qos_reg_cfg_t                       reg_cfg;
  logic           [ReqCountW-1:0]     port_reg_owed;
  logic                               port_reg_credit;
  logic                               reg_port_allow;
  logic           [LoadW-1:0]         reg_port_load;

  qos_level_cfg_t                     level_cfg;
  logic           [CountW-1:0]        level_free;
  logic           [QueuedW-1:0]       level_queued;
  logic           [LoadW-1:0]         level_load;

  qos_host_cfg_t  [NUM_HOSTS-1:0]     quota_cfg;
  logic           [NUM_HOSTS-1:0]     quota_take;
  logic                               quota_alloc_valid;
  logic           [EntryW-1:0]        quota_alloc_entry;
  op_source_e                         quota_alloc_source;
  logic                               quota_alloc_background;
  logic           [HostW-1:0]         quota_alloc_host;
  logic           [HomeEntries-1:0]   quota_freed;
  logic           [NUM_HOSTS-1:0]     quota_full;
  logic                               quota_bg_take;
  logic                               quota_bg_full;

  reg_req_t                           regs_req;
  reg_rsp_t                           regs_rsp;
  qos_host_cfg_t  [NUM_HOSTS-1:0]     regs_home_qos;
  qos_level_cfg_t                     regs_home_level;
  qos_reg_cfg_t   [NUM_HOSTS-1:0]     regs_host_reg;

  lpc_qos_regulator #(
    .REQ_CREDITS(REQ_CREDITS)
  ) u_regulator (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_reg_cfg   (reg_cfg),
    .port_reg_owed  (port_reg_owed),
    .port_reg_credit(port_reg_credit),
    .reg_port_allow (reg_port_allow),
    .reg_port_load  (reg_port_load)
  );

  lpc_home_level #(
    .HOME_ENTRIES (HomeEntries),
    .QUEUE_ENTRIES(QueueEntries)
  ) u_level (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_home_level     (level_cfg),
    .trk_level_free_count(level_free),
    .disp_level_queued   (level_queued),
    .level_rsp_load      (level_load)
  );

  lpc_home_quota #(
    .NUM_HOSTS   (NUM_HOSTS),
    .HOME_ENTRIES(HomeEntries),
    .REQ_ENTRIES (HomeEntries)
  ) u_quota (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .regs_home_qos              (quota_cfg),
    .arb_quota_take             (quota_take),
    .arb_quota_bg_take          (quota_bg_take),
    .pipe_quota_alloc_valid     (quota_alloc_valid),
    .pipe_quota_alloc_entry     (quota_alloc_entry),
    .pipe_quota_alloc_source    (quota_alloc_source),
    .pipe_quota_alloc_background(quota_alloc_background),
    .pipe_quota_alloc_host      (quota_alloc_host),
    .trk_quota_freed            (quota_freed),
    .quota_arb_full             (quota_full),
    .quota_arb_bg_full          (quota_bg_full)
  );

  lpc_regs_qos #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .READ_BUF_SLOTS (READ_BUF_SLOTS),
    .FEATURE_QOS_REG(FEATURE_QOS_REG)
  ) u_regs (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_qos_req   (regs_req),
    .qos_regs_rsp   (regs_rsp),
    .regs_home_qos  (regs_home_qos),
    .regs_home_level(regs_home_level),
    .regs_host_reg  (regs_host_reg)
  );

  // Unchecked register outputs
  logic unused_regs;
  assign unused_regs = ^{regs_home_qos, regs_host_reg};

  // Regulator model
  // Host and port stand-ins: the host sends on every credit it holds while it
  // wants to, and the port takes each request in the cycle after it is sent
  bit          host_wants;
  int unsigned host_credits;
  int unsigned owed;
  bit          sent_q;

  // Settings and bucket
  bit          used_enable;
  longint      used_rate;
  longint      used_capacity;
  longint      tokens;
  logic [LoadW-1:0] model_level;

  // Measurement
  bit          credit_history [Window];
  int unsigned window_count;
  int unsigned level_seen [4];

  assign port_reg_owed   = ReqCountW'(owed);
  assign port_reg_credit = (owed != 0) && reg_port_allow;

  function automatic logic [LoadW-1:0] level_of(int unsigned withheld);
    if (withheld * 4 >= 3 * REQ_CREDITS) return 2'd3;
    if (withheld * 2 >= REQ_CREDITS) return 2'd2;
    if (withheld * 4 >= REQ_CREDITS) return 2'd1;
    return 2'd0;
  endfunction

  task automatic regulator_reset_model();
    host_credits  = 0;
    owed          = REQ_CREDITS;
    sent_q        = 1'b0;
    used_enable   = 1'b0;
    used_rate     = longint'(OneLine);
    used_capacity = longint'(OneLine);
    tokens        = longint'(OneLine);
    model_level   = '0;
    window_count  = 0;
    for (int i = 0; i < int'(Window); i++) begin
      credit_history[i] = 1'b0;
    end
  endtask

  // Compare and step
  always @(posedge clk) begin
    if (rst_n) begin
      bit credit;
      bit allow;
      int slot;

      allow = !used_enable || (tokens >= longint'(OneLine));
      if (reg_port_allow !== allow) begin
        fail($sformatf("regulator allow %0b, model %0b (tokens %0d, rate %0d, capacity %0d)",
                       reg_port_allow, allow, tokens, used_rate, used_capacity));
      end
      if (reg_port_load !== model_level) begin
        fail($sformatf("regulator level %0d, model %0d", reg_port_load, model_level));
      end
      level_seen[reg_port_load]++;
      credit = (owed != 0) && allow;

      // Bucket step
      if (!used_enable) begin
        tokens = ((reg_cfg.burst == 0) ? longint'(1) : longint'(reg_cfg.burst)) *
                 longint'(OneLine);
      end else if (credit) begin
        tokens = tokens - longint'(OneLine) + used_rate;
      end else if (owed == 0 || tokens >= longint'(OneLine)) begin
        tokens = (tokens + used_rate > used_capacity) ? used_capacity : tokens + used_rate;
      end else begin
        tokens = tokens + used_rate;
      end
      model_level = used_enable ? level_of(owed) : '0;

      // Registered settings
      used_enable   = reg_cfg.enable;
      used_rate     = (32'(reg_cfg.rate) > OneLine) ? longint'(OneLine) : longint'(reg_cfg.rate);
      used_capacity = ((reg_cfg.burst == 0) ? longint'(1) : longint'(reg_cfg.burst)) *
                      longint'(OneLine);

      // Credits over the sliding window
      slot = int'(cycle % longint'(Window));
      window_count = window_count - int'(credit_history[slot]) + int'(credit);
      credit_history[slot] = credit;

      // Host and port, changed after the edge so the regulator samples the old count
      #1;
      owed = owed - int'(credit) + int'(sent_q);
      sent_q = host_wants && (host_credits > 0);
      host_credits = host_credits - int'(sent_q) + int'(credit);
    end
  end

  // Check one window
  task automatic check_windows(string name, int unsigned rate, int unsigned cycles);
    real expected;
    real error;
    real worst;
    longint checked;
    expected = real'(Window) * real'(rate) / real'(OneLine);
    worst    = 0.0;
    checked  = 0;
    // Fill one window first
    repeat (Window + 100) @(posedge clk);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(posedge clk);
      #1;
      error = (real'(window_count) - expected) / expected;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      checked++;
    end
    $display("[%0d] %s: rate %0.2f%% of a line, %0d windows of %0d cycles, expected %0.1f credits, worst error %0.2f%% (requirement 3%%)",
             cycle, name, 100.0 * real'(rate) / real'(OneLine), checked, Window, expected,
             100.0 * worst);
    if (worst > 0.03) begin
      fail($sformatf("%s: a window is %0.2f%% off the programmed rate", name, 100.0 * worst));
    end
  endtask

  task automatic set_regulator(bit enable, int unsigned rate, int unsigned burst);
    #2;
    reg_cfg.enable = enable;
    reg_cfg.rate   = QosRateW'(rate);
    reg_cfg.burst  = QosBurstW'(burst);
  endtask

  task automatic regulator_tests();
    int unsigned credits_seen;
    int unsigned run;
    int unsigned run_max;

    $display("[%0d] regulator: disabled, credits flow at once", cycle);
    host_wants = 1'b1;
    set_regulator(1'b0, 0, 0);
    repeat (200) @(posedge clk);

    // Rates low to near full
    begin
      int unsigned percents [4] = '{5, 20, 50, 90};
      for (int i = 0; i < 4; i++) begin
        int unsigned rate;
        rate = (percents[i] * OneLine) / 100;
        set_regulator(1'b1, rate, 8);
        check_windows($sformatf("regulation %0d%%", percents[i]), rate, 15000);
      end
    end

    // Rate zero
    $display("[%0d] regulator: rate zero", cycle);
    set_regulator(1'b1, 0, 4);
    repeat (100) @(posedge clk);
    credits_seen = 0;
    for (int c = 0; c < 2000; c++) begin
      @(posedge clk);
      credits_seen += int'(port_reg_credit);
    end
    if (credits_seen != 0) begin
      fail($sformatf("rate zero returned %0d credits", credits_seen));
    end
    if (reg_port_load != 2'd3) begin
      fail($sformatf("rate zero with every credit withheld gives level %0d", reg_port_load));
    end

    // Full and clamped rates
    begin
      int unsigned rates [2] = '{32'h1_0000, 32'h1_FFFF};
      for (int i = 0; i < 2; i++) begin
        $display("[%0d] regulator: rate 0x%0h", cycle, rates[i]);
        set_regulator(1'b1, rates[i], 1);
        repeat (50) @(posedge clk);
        credits_seen = 0;
        for (int c = 0; c < 1000; c++) begin
          @(posedge clk);
          credits_seen += int'(port_reg_credit || owed == 0);
        end
        if (credits_seen < 990) begin
          fail($sformatf("rate 0x%0h returned %0d credits in 1000 cycles", rates[i],
                         credits_seen));
        end
      end
    end

    // Burst of one, never two credits in a row below one line per cycle
    $display("[%0d] regulator: burst 1 at 37.5%%", cycle);
    set_regulator(1'b1, 32'h6000, 1);
    check_windows("burst 1", 32'h6000, 2000);
    run = 0;
    run_max = 0;
    for (int c = 0; c < 2000; c++) begin
      @(posedge clk);
      run = port_reg_credit ? run + 1 : 0;
      if (run > run_max) run_max = run;
    end
    if (run_max > 1) begin
      fail($sformatf("burst 1 returned %0d credits in a row", run_max));
    end

    // Idle burst
    $display("[%0d] regulator: burst of 12 after an idle time", cycle);
    set_regulator(1'b1, 32'h0800, 12);
    // Long enough for every credit to come back and the bucket to fill
    host_wants = 1'b0;
    repeat ((REQ_CREDITS + 12) * 32 + 500) @(posedge clk);
    #2;
    host_wants = 1'b1;
    run = 0;
    run_max = 0;
    for (int c = 0; c < 200; c++) begin
      @(posedge clk);
      run = port_reg_credit ? run + 1 : 0;
      if (run > run_max) run_max = run;
    end
    if (run_max < 12 || run_max > 13) begin
      fail($sformatf("burst 12 gave %0d credits in a row", run_max));
    end

    // Settings under traffic
    $display("[%0d] regulator: random settings under traffic", cycle);
    for (int i = 0; i < 60; i++) begin
      set_regulator(chance(85), chance(10) ? 0 : $urandom_range(OneLine + 100),
                    chance(10) ? 0 : $urandom_range(255));
      host_wants = chance(80);
      repeat ($urandom_range(400, 20)) @(posedge clk);
    end

    // Reset in mid-traffic with the regulator active, settings kept and
    // changed again in the first cycle after reset
    $display("[%0d] regulator: reset under traffic", cycle);
    set_regulator(1'b1, 32'h4000, 4);
    host_wants = 1'b1;
    repeat (500) @(posedge clk);
    do_reset(3);
    set_regulator(1'b1, 32'h2000, 2);
    check_windows("after reset", 32'h2000, 3000);
    set_regulator(1'b0, 0, 0);
    repeat (100) @(posedge clk);

    $display("[%0d] regulator: levels seen 0:%0d 1:%0d 2:%0d 3:%0d", cycle, level_seen[0],
             level_seen[1], level_seen[2], level_seen[3]);
    foreach (level_seen[l]) begin
      if (level_seen[l] == 0) begin
        fail($sformatf("regulator level %0d never seen", l));
      end
    end
  endtask

  // Home level
  function automatic logic [LoadW-1:0] home_level_of(qos_level_cfg_t cfg, int unsigned free,
                                                     int unsigned queued);
    logic [LoadW-1:0] level;
    int unsigned      busy;
    busy  = HomeEntries - free;
    level = '0;
    for (int n = 0; n < 3; n++) begin
      if (longint'(busy) * 256 >= longint'(cfg.tracker[n]) * HomeEntries ||
          longint'(queued) * 256 >= longint'(cfg.media_queue[n]) * HomeEntries) begin
        level = LoadW'(n + 1);
      end
    end
    return level;
  endfunction

  task automatic level_tests();
    int unsigned seen [4];
    int unsigned queued_above;
    logic [LoadW-1:0] expected;
    $display("[%0d] home level: %0d entries, up to %0d queued, random thresholds and occupancies",
             cycle, HomeEntries, QueueEntries);
    seen = '{0, 0, 0, 0};
    queued_above = 0;
    for (int round = 0; round < 400; round++) begin
      case (round % 4)
        0: level_cfg = {8'd224, 8'd192, 8'd128, 8'd224, 8'd192, 8'd128};
        1: level_cfg = {24'($urandom), 24'($urandom)};
        2: level_cfg = '0;
        default: begin
          level_cfg = {24'($urandom), 24'($urandom)};
          level_cfg.tracker[$urandom_range(2)] = '1;
        end
      endcase
      repeat (6) @(posedge clk);
      #1;
      for (int c = 0; c < 20; c++) begin
        int unsigned free;
        int unsigned queued;
        free   = chance(10) ? HomeEntries : (chance(10) ? 0 : $urandom_range(HomeEntries));
        queued = chance(30) ? 0 : (chance(10) ? $urandom_range(QueueEntries, HomeEntries)
                                              : $urandom_range(HomeEntries));
        level_free   = CountW'(free);
        level_queued = QueuedW'(queued);
        expected = home_level_of(level_cfg, free, queued);
        queued_above += int'(queued > HomeEntries);
        @(posedge clk);
        #1;
        if (level_load !== expected) begin
          fail($sformatf("home level %0d, expected %0d (free %0d, queued %0d)", level_load,
                         expected, free, queued));
        end
        seen[expected]++;
      end
    end
    $display("[%0d] home level: values seen 0:%0d 1:%0d 2:%0d 3:%0d, queued above entries %0d",
             cycle, seen[0], seen[1], seen[2], seen[3], queued_above);
    foreach (seen[l]) begin
      if (seen[l] == 0) fail($sformatf("home level %0d never produced", l));
    end
    if (queued_above == 0) fail("no queued count above the entries");
    level_free   = CountW'(HomeEntries);
    level_queued = '0;
  endtask

  // Tracker quota
  int          held [NUM_HOSTS];
  int          other_held;
  int          owner [HomeEntries];
  int          alloc_host_q [2];
  bit          alloc_valid_q [2];
  longint      last_free;
  longint      quota_changed;
  int unsigned quota_eff [NUM_HOSTS];
  int unsigned quota_hits;
  int unsigned quota_takes;
  int unsigned other_allocs;

  task automatic set_quota(int host, int unsigned quota);
    quota_cfg[host].tracker_quota = QuotaW'(quota);
    quota_eff[host] = (quota == 0) ? 1 : quota;
    quota_changed = cycle;
  endtask

  task automatic quota_tests();
    $display("[%0d] tracker quota: %0d entries, %0d hosts", cycle, HomeEntries, NUM_HOSTS);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      held[h] = 0;
      set_quota(h, HomeEntries - HomeEntries / 4);
    end
    for (int e = 0; e < int'(HomeEntries); e++) begin
      owner[e] = -1;
    end
    other_held   = 0;
    other_allocs = 0;
    alloc_valid_q = '{0, 0};
    quota_hits  = 0;
    quota_takes = 0;
    last_free   = cycle;
    for (int c = 0; c < 20000; c++) begin
      int pick;
      int free_count;
      int taken;
      @(posedge clk);
      #1;

      // Check the flags against the entries held and in flight. A freed entry
      // returns to the pool up to eight cycles after it is freed.
      if (cycle > quota_changed + 3) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (held[h] >= int'(quota_eff[h]) && !quota_full[h]) begin
            fail($sformatf("host %0d holds %0d entries, quota %0d, not held back", h, held[h],
                           quota_eff[h]));
          end
          if (held[h] < int'(quota_eff[h]) && quota_full[h] && cycle > last_free + 8) begin
            fail($sformatf("host %0d holds %0d entries, quota %0d, held back", h, held[h],
                           quota_eff[h]));
          end
          quota_hits += int'(quota_full[h]);
        end
      end

      // Allocate two cycles later
      quota_alloc_valid      = 1'b0;
      quota_alloc_source     = SRC_OP_HOST;
      quota_alloc_background = 1'b0;
      quota_bg_take          = 1'b0;
      taken = 0;
      for (int h = 0; h < NUM_HOSTS; h++) taken += held[h];
      if (alloc_valid_q[1]) begin
        free_count = 0;
        for (int e = 0; e < int'(HomeEntries); e++) begin
          if (owner[e] == -1 && !quota_alloc_valid) begin
            owner[e]          = alloc_host_q[1];
            quota_alloc_valid = 1'b1;
            quota_alloc_entry = EntryW'(e);
            quota_alloc_host  = HostW'(alloc_host_q[1]);
          end
        end
        if (!quota_alloc_valid) fail("no free entry for an allocation");
      end else if (chance(15) && taken + other_held + 3 < int'(HomeEntries)) begin
        // Allocate a background entry
        for (int e = 0; e < int'(HomeEntries); e++) begin
          if (owner[e] == -1 && !quota_alloc_valid) begin
            owner[e]          = -2;
            quota_alloc_valid = 1'b1;
            quota_alloc_entry = EntryW'(e);
            quota_alloc_host  = HostW'($urandom_range(NUM_HOSTS - 1));
          end
        end
        case ($urandom_range(4))
          0: quota_alloc_source = SRC_OP_CONFIG;
          1: quota_alloc_source = SRC_OP_BIRSP;
          2: quota_alloc_source = SRC_OP_REPLAY;
          3: quota_alloc_source = SRC_OP_BG;
          default: quota_alloc_source = SRC_OP_HOST;
        endcase
        quota_alloc_background = (quota_alloc_source == SRC_OP_HOST) || chance(50);
        if (quota_alloc_valid) begin
          other_held++;
          other_allocs++;
          // Background op from the pool
          quota_bg_take = (quota_alloc_source == SRC_OP_BG) && quota_alloc_background;
          if (quota_bg_take && quota_bg_full) begin
            quota_bg_take = 1'b0;
            quota_alloc_background = 1'b0;
          end
        end
      end
      alloc_valid_q[1] = alloc_valid_q[0];
      alloc_host_q[1]  = alloc_host_q[0];

      // Take an unheld host
      quota_take = '0;
      pick = $urandom_range(NUM_HOSTS - 1);
      alloc_valid_q[0] = 1'b0;
      if (chance(70) && !quota_full[pick] && !quota_bg_take &&
          taken + other_held + 2 < int'(HomeEntries)) begin
        quota_take[pick] = 1'b1;
        held[pick]++;
        alloc_valid_q[0] = 1'b1;
        alloc_host_q[0]  = pick;
        quota_takes++;
      end

      // Free a few entries
      quota_freed = '0;
      for (int e = 0; e < int'(HomeEntries); e++) begin
        if (owner[e] != -1 && !(quota_alloc_valid && quota_alloc_entry == EntryW'(e)) &&
            chance((c % 3000 < 1500) ? 2 : 8)) begin
          quota_freed[e] = 1'b1;
          last_free = cycle;
          if (owner[e] >= 0) begin
            held[owner[e]]--;
          end else begin
            other_held--;
          end
          owner[e] = -1;
        end
      end

      // Random quota changes
      if (c % 700 == 699) begin
        int h;
        h = $urandom_range(NUM_HOSTS - 1);
        set_quota(h, chance(20) ? 0 : $urandom_range(HomeEntries + 4));
      end
    end
    quota_take        = '0;
    quota_bg_take     = 1'b0;
    quota_freed       = '0;
    quota_alloc_valid = 1'b0;
    $display("[%0d] tracker quota: %0d takes, held back in %0d host-cycles, %0d other allocations",
             cycle, quota_takes, quota_hits, other_allocs);
    if (quota_hits == 0 || quota_takes == 0) begin
      fail("tracker quota never reached");
    end
    if (other_allocs == 0) fail("no allocation outside the host requests");
  endtask

  // Tracker reserves and pool
  int unsigned reserve [NUM_HOSTS];
  longint      host_last_free [NUM_HOSTS];

  // Pool from exact counts
  function automatic int pool_left();
    int committed;
    committed = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      committed += (held[h] > int'(reserve[h])) ? held[h] : int'(reserve[h]);
    end
    return int'(HomeEntries) - committed;
  endfunction

  // Free host entries
  task automatic reserve_drain();
    quota_take        = '0;
    quota_alloc_valid = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    quota_freed = '0;
    for (int e = 0; e < int'(HomeEntries); e++) begin
      if (owner[e] >= 0) begin
        quota_freed[e] = 1'b1;
        held[owner[e]]--;
        owner[e] = -1;
      end
    end
    @(posedge clk);
    #1;
    quota_freed = '0;
  endtask

  // Random takes and frees
  task automatic reserve_tests();
    int unsigned pool_hits;
    int unsigned reserve_takes;
    int unsigned pool_takes;
    longint      settled;
    longint      last_any_free;
    $display("[%0d] tracker reserves: %0d entries, %0d hosts", cycle, HomeEntries, NUM_HOSTS);
    // Start from reset, so that no entry of the quota test is still counted
    quota_take        = '0;
    quota_bg_take     = 1'b0;
    quota_freed       = '0;
    quota_alloc_valid = 1'b0;
    do_reset(3);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      held[h] = 0;
      reserve[h] = 0;
      host_last_free[h] = cycle;
      set_quota(h, HomeEntries);
      quota_cfg[h].tracker_reserve = '0;
    end
    for (int e = 0; e < int'(HomeEntries); e++) begin
      owner[e] = -1;
    end
    alloc_valid_q = '{0, 0};
    pool_hits     = 0;
    reserve_takes = 0;
    pool_takes    = 0;
    last_any_free = cycle;
    settled       = cycle;
    for (int phase = 0; phase < 8; phase++) begin
      int left;

      // New reserves on an empty home
      reserve_drain();
      left = int'(HomeEntries);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        int unsigned share;
        share = (phase >= 6) ? int'(HomeEntries) / NUM_HOSTS
                             : $urandom_range(int'(HomeEntries) / NUM_HOSTS);
        if (phase >= 6 && h == NUM_HOSTS - 1) share = left;
        if (int'(share) > left) share = left;
        reserve[h] = share;
        left -= int'(share);
        quota_cfg[h].tracker_reserve = QuotaW'(share);
        if (phase == 3) set_quota(h, $urandom_range(HomeEntries, 1));
      end
      $display("[%0d] tracker reserves: phase %0d, %0d entries left to the pool", cycle, phase,
               left);
      repeat (2 * HomeEntries + 16) @(posedge clk);
      #1;
      settled = cycle;

      for (int c = 0; c < 3000; c++) begin
        int pick;
        int free_pct;

        // Check flags against counts
        if (pool_left() < 0) begin
          fail($sformatf("hosts hold or reserve %0d entries more than the home has",
                         -pool_left()));
        end
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (held[h] < int'(reserve[h]) && held[h] < int'(quota_eff[h]) && quota_full[h] &&
              cycle > host_last_free[h] + 8) begin
            fail($sformatf("host %0d holds %0d entries below its reserve %0d, held back", h,
                           held[h], reserve[h]));
          end
          if (held[h] < int'(quota_eff[h]) && quota_full[h] && pool_left() >= 5 &&
              cycle > last_any_free + 12 && cycle > settled + 8) begin
            fail($sformatf("host %0d held back with %0d entries left in the pool", h,
                           pool_left()));
          end
          pool_hits += int'(quota_full[h] && held[h] >= int'(reserve[h]) &&
                            held[h] < int'(quota_eff[h]));
        end

        // Allocate two cycles later
        quota_alloc_valid      = 1'b0;
        quota_alloc_source     = SRC_OP_HOST;
        quota_alloc_background = 1'b0;
        if (alloc_valid_q[1]) begin
          for (int e = 0; e < int'(HomeEntries); e++) begin
            if (owner[e] == -1 && !quota_alloc_valid) begin
              owner[e]          = alloc_host_q[1];
              quota_alloc_valid = 1'b1;
              quota_alloc_entry = EntryW'(e);
              quota_alloc_host  = HostW'(alloc_host_q[1]);
            end
          end
          if (!quota_alloc_valid) fail("no free entry for an allocation");
        end
        alloc_valid_q[1] = alloc_valid_q[0];
        alloc_host_q[1]  = alloc_host_q[0];

        // Take an allowed host
        quota_take = '0;
        alloc_valid_q[0] = 1'b0;
        pick = $urandom_range(NUM_HOSTS - 1);
        if (chance(80) && !quota_full[pick]) begin
          if (held[pick] < int'(reserve[pick])) reserve_takes++;
          else pool_takes++;
          quota_take[pick] = 1'b1;
          held[pick]++;
          alloc_valid_q[0] = 1'b1;
          alloc_host_q[0]  = pick;
        end

        // Free entries, slowly in the first half of a phase so that the pool fills,
        // and host 0 never in odd phases, as a host that holds its credits
        free_pct = (c < 1500) ? 1 : 6;
        quota_freed = '0;
        for (int e = 0; e < int'(HomeEntries); e++) begin
          if (owner[e] >= 0 && !(quota_alloc_valid && quota_alloc_entry == EntryW'(e)) &&
              !(phase % 2 == 1 && owner[e] == 0) && chance(free_pct)) begin
            quota_freed[e] = 1'b1;
            held[owner[e]]--;
            host_last_free[owner[e]] = cycle;
            last_any_free = cycle;
            owner[e] = -1;
          end
        end

        // Lower a reserve under traffic
        if (phase == 4 && c == 1500) begin
          quota_cfg[0].tracker_reserve = '0;
          reserve[0] = 0;
          settled = cycle;
        end
        @(posedge clk);
        #1;
      end
    end
    reserve_drain();
    quota_take = '0;
    $display("[%0d] tracker reserves: %0d takes within reserves, %0d from the pool, pool closed in %0d host-cycles",
             cycle, reserve_takes, pool_takes, pool_hits);
    if (reserve_takes == 0 || pool_takes == 0 || pool_hits == 0) begin
      fail("tracker reserves: reserve, pool or a full pool never reached");
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      set_quota(h, HomeEntries - HomeEntries / 4);
    end
  endtask

  // QoS registers
  task automatic reg_access(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output reg_rsp_t rsp);
    regs_req.read  = !write;
    regs_req.write = write;
    regs_req.addr  = addr;
    regs_req.wdata = wdata;
    regs_req.strb  = strb;
    #1;
    rsp = regs_rsp;
    @(posedge clk);
    #1;
    regs_req = '0;
    // The APB port completes at most one access every three cycles
    repeat (2) @(posedge clk);
    #1;
  endtask

  task automatic expect_read(logic [15:0] addr, bit mapped, logic [31:0] value, string name);
    reg_rsp_t rsp;
    reg_access(1'b0, addr, '0, '0, rsp);
    if (rsp.hit !== mapped || rsp.error !== 1'b0) begin
      fail($sformatf("%s at %h: hit %0b error %0b, expected hit %0b", name, addr, rsp.hit,
                     rsp.error, mapped));
    end else if (mapped && rsp.rdata !== value) begin
      fail($sformatf("%s at %h reads %h, expected %h", name, addr, rsp.rdata, value));
    end
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] value, logic [3:0] strb = '1);
    reg_rsp_t rsp;
    reg_access(1'b1, addr, value, strb, rsp);
  endtask

  task automatic register_tests();
    int unsigned tracker_reset;
    int unsigned rbuf_reset;
    int unsigned tracker_reserve;
    int unsigned rbuf_reserve;
    tracker_reserve = (HomeEntries / (2 * NUM_HOSTS) < 1) ? 1 : HomeEntries / (2 * NUM_HOSTS);
    rbuf_reserve = (READ_BUF_SLOTS / (2 * NUM_HOSTS) < 1) ? 1 : READ_BUF_SLOTS / (2 * NUM_HOSTS);
    tracker_reset = HomeEntries / NUM_HOSTS + tracker_reserve;
    rbuf_reset    = READ_BUF_SLOTS / NUM_HOSTS + rbuf_reserve;
    $display("[%0d] registers: reset values, quotas %0d and %0d", cycle, tracker_reset,
             rbuf_reset);
    for (int h = 0; h < 8; h++) begin
      bit host;
      host = (h < int'(NUM_HOSTS));
      expect_read(16'h0100 + 16'(4 * h), host, 32'h1, "WEIGHT");
      expect_read(16'h0120 + 16'(4 * h), host, 32'(tracker_reset), "TRACKER_QUOTA");
      expect_read(16'h0140 + 16'(4 * h), host, 32'(rbuf_reset), "RBUF_QUOTA");
      expect_read(16'h0160 + 16'(4 * h), host && FEATURE_QOS_REG, 32'h0001_0000, "REG_RATE");
      expect_read(16'h0180 + 16'(4 * h), host && FEATURE_QOS_REG, 32'h0000_1000,
                  "REG_CONTROL");
      expect_read(16'h01C0 + 16'(4 * h), host, 32'(tracker_reserve), "TRACKER_RESERVE");
      expect_read(16'h01E0 + 16'(4 * h), host, 32'(rbuf_reserve), "RBUF_RESERVE");
    end
    expect_read(16'h01A0, 1'b1, 32'h00E0_C080, "LEVEL_TRACKER");
    expect_read(16'h01A4, 1'b1, 32'h00E0_C080, "LEVEL_QUEUE");
    begin
      logic [15:0] holes [4] = '{16'h01A8, 16'h01BC, 16'h0200, 16'h00FC};
      for (int i = 0; i < 4; i++) expect_read(holes[i], 1'b0, '0, "unmapped");
    end

    // Clamped reserve write
    $display("[%0d] registers: reserves %0d and %0d, clamped writes", cycle, tracker_reserve,
             rbuf_reserve);
    write_reg(16'h01C0, 32'hFFFF_FFFF);
    expect_read(16'h01C0, 1'b1, 32'(HomeEntries - (NUM_HOSTS - 1) * tracker_reserve),
                "TRACKER_RESERVE[0] clamped");
    write_reg(16'h01E0, 32'h0000_0005, 4'b0001);
    expect_read(16'h01E0, 1'b1, 32'h5, "RBUF_RESERVE[0]");
    write_reg(16'h01E0, 32'h0000_FF00, 4'b0010);
    expect_read(16'h01E0, 1'b1, 32'(READ_BUF_SLOTS - (NUM_HOSTS - 1) * rbuf_reserve),
                "RBUF_RESERVE[0] clamped after a strobe");
    if (NUM_HOSTS > 1) begin
      write_reg(16'h01C4, 32'h0000_0FFF);
      expect_read(16'h01C4, 1'b1, 32'(tracker_reserve), "TRACKER_RESERVE[1] with no room");
      write_reg(16'h01C0, 32'h0);
      write_reg(16'h01C4, 32'h0000_0FFF);
      expect_read(16'h01C4, 1'b1, 32'(HomeEntries - (NUM_HOSTS - 2) * tracker_reserve),
                  "TRACKER_RESERVE[1] clamped");
      if (regs_home_qos[1].tracker_reserve !==
          QuotaW'(HomeEntries - (NUM_HOSTS - 2) * tracker_reserve) ||
          regs_home_qos[0].tracker_reserve !== '0) begin
        fail("TRACKER_RESERVE not on the home settings");
      end
    end

    $display("[%0d] registers: writes, strobes and the rate clamp", cycle);
    write_reg(16'h0100, 32'hFFFF_FFF7);
    expect_read(16'h0100, 1'b1, 32'h7, "WEIGHT[0]");
    write_reg(16'h0124, 32'h0000_0ABC);
    if (NUM_HOSTS > 1) expect_read(16'h0124, 1'b1, 32'hABC, "TRACKER_QUOTA[1]");
    write_reg(16'h0140, 32'hFFFF_FFFF);
    expect_read(16'h0140, 1'b1, 32'h1FF, "RBUF_QUOTA[0]");
    write_reg(16'h01A0, 32'h1122_3344, 4'b0101);
    expect_read(16'h01A0, 1'b1, 32'h0022_C044, "LEVEL_TRACKER");
    write_reg(16'h01A4, 32'hFF03_0201);
    expect_read(16'h01A4, 1'b1, 32'h0003_0201, "LEVEL_QUEUE");
    if (FEATURE_QOS_REG) begin
      write_reg(16'h0160, 32'h0000_8000);
      expect_read(16'h0160, 1'b1, 32'h0000_8000, "REG_RATE[0]");
      write_reg(16'h0160, 32'h0001_0001);
      expect_read(16'h0160, 1'b1, 32'h0001_0000, "REG_RATE[0] clamped");
      write_reg(16'h0160, 32'h0000_1234);
      write_reg(16'h0160, 32'h8000_0000, 4'b1000);
      expect_read(16'h0160, 1'b1, 32'h0001_0000, "REG_RATE[0] clamped after a strobe");
      write_reg(16'h0180, 32'hFFFF_A501);
      expect_read(16'h0180, 1'b1, 32'h0000_A501, "REG_CONTROL[0]");
      if (regs_host_reg[0].enable !== 1'b1 || regs_host_reg[0].burst !== 8'hA5 ||
          regs_host_reg[0].rate !== 17'h1_0000) begin
        fail("REG_CONTROL and REG_RATE of host 0 not on the regulator settings");
      end
    end else begin
      write_reg(16'h0180, 32'h0000_1001);
      if (regs_host_reg[0] !== '0) fail("regulator settings driven in a build without them");
    end
    if (regs_home_qos[0].weight !== 4'h7 || regs_home_qos[0].rbuf_quota !== 9'h1FF ||
        regs_home_level.tracker[0] !== 8'h44 || regs_home_level.tracker[2] !== 8'h22 ||
        regs_home_level.media_queue[1] !== 8'h02) begin
      fail("register values not on the home settings");
    end
    if (NUM_HOSTS > 1 && regs_home_qos[1].tracker_quota !== 12'hABC) begin
      fail("TRACKER_QUOTA[1] not on the home settings");
    end

    // Reset restores registers
    do_reset(2);
    expect_read(16'h0100, 1'b1, 32'h1, "WEIGHT[0] after reset");
    expect_read(16'h01C0, 1'b1, 32'(tracker_reserve), "TRACKER_RESERVE[0] after reset");
    expect_read(16'h01A0, 1'b1, 32'h00E0_C080, "LEVEL_TRACKER after reset");
    if (FEATURE_QOS_REG) begin
      expect_read(16'h0180, 1'b1, 32'h0000_1000, "REG_CONTROL[0] after reset");
    end
  endtask

  // Reset and main sequence
  task automatic do_reset(int unsigned length);
    #2;
    rst_n = 1'b0;
    regulator_reset_model();
    repeat (length) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors       = 0;
    host_wants   = 1'b0;
    reg_cfg      = '0;
    level_cfg    = '1;
    level_free   = CountW'(HomeEntries);
    level_queued = '0;
    quota_cfg    = '0;
    quota_take   = '0;
    quota_bg_take = 1'b0;
    quota_freed  = '0;
    quota_alloc_valid      = 1'b0;
    quota_alloc_entry      = '0;
    quota_alloc_source     = SRC_OP_HOST;
    quota_alloc_background = 1'b0;
    quota_alloc_host       = '0;
    regs_req     = '0;
    level_seen   = '{0, 0, 0, 0};
    rst_n = 1'b1;
    #1;
    do_reset(3);
    $display("[%0d] reset released", cycle);

    register_tests();
    level_tests();
    quota_tests();
    reserve_tests();
    if (FEATURE_QOS_REG) begin
      regulator_tests();
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
