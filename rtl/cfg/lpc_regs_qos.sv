// QoS register window

module lpc_regs_qos
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 4,
  parameter int unsigned NUM_MEDIA       = 8,
  parameter int unsigned TRACKER_ENTRIES = 512,
  parameter int unsigned READ_BUF_SLOTS  = 64,
  parameter bit          FEATURE_QOS_REG = 1'b1
) (
  input  logic                           clk,
  input  logic                           rst_n,
  input  reg_req_t                       regs_qos_req,
  output reg_rsp_t                       qos_regs_rsp,
  output qos_host_cfg_t  [NUM_HOSTS-1:0] regs_home_qos,
  output qos_level_cfg_t                 regs_home_level,
  output qos_reg_cfg_t   [NUM_HOSTS-1:0] regs_host_reg
);

  localparam int unsigned HomeEntries = home_entries(TRACKER_ENTRIES, NUM_MEDIA);
  localparam int unsigned ReqEntries = home_entries(TRACKER_ENTRIES, NUM_MEDIA);
  localparam int unsigned ReserveSumW = QuotaW + 4;

  // Reset quotas are an even share plus the reserve, so a burst can pass the
  // share while a host that holds back its credits keeps the rest of the pool
  localparam int unsigned TrackerReserveReset = reserve_reset(ReqEntries, NUM_HOSTS);
  localparam int unsigned RbufReserveReset = reserve_reset(READ_BUF_SLOTS, NUM_HOSTS);
  localparam int unsigned TrackerQuotaReset = HomeEntries / NUM_HOSTS + TrackerReserveReset;
  localparam int unsigned RbufQuotaReset = READ_BUF_SLOTS / NUM_HOSTS + RbufReserveReset;

  localparam logic [QosRateW-1:0] RateReset = QosRateW'(1) << QosRateFractionW;
  localparam logic [QosBurstW-1:0] BurstReset = QosBurstW'(16);
  localparam logic [LevelThresholdW-1:0] Level1Reset = LevelThresholdW'(128);
  localparam logic [LevelThresholdW-1:0] Level2Reset = LevelThresholdW'(192);
  localparam logic [LevelThresholdW-1:0] Level3Reset = LevelThresholdW'(224);
  localparam logic [ApbDataW-1:0] OneLineWord = ApbDataW'(RateReset);

  // Word address fields
  localparam int unsigned QosIndexLsb = 2;
  localparam int unsigned QosIndexW = 3;
  localparam int unsigned HostCountW = $clog2(MaxHosts + 1);
  localparam int unsigned QosBankLsb = QosIndexLsb + QosIndexW;
  localparam int unsigned QosBankW = 3;
  localparam int unsigned QosWindowLsb = QosBankLsb + QosBankW;

  // Register fields
  localparam int unsigned ControlEnableBit = 0;
  localparam int unsigned ControlBurstLsb = 8;
  localparam int unsigned LevelWordW = LoadLevels * LevelThresholdW;

  // Word offsets inside the window
  localparam logic [QosBankW-1:0] BankWeight = QosBankW'(0);
  localparam logic [QosBankW-1:0] BankTrackerQuota = QosBankW'(1);
  localparam logic [QosBankW-1:0] BankRbufQuota = QosBankW'(2);
  localparam logic [QosBankW-1:0] BankRate = QosBankW'(3);
  localparam logic [QosBankW-1:0] BankControl = QosBankW'(4);
  localparam logic [QosBankW-1:0] BankLevel = QosBankW'(5);
  localparam logic [QosBankW-1:0] BankTrackerReserve = QosBankW'(6);
  localparam logic [QosBankW-1:0] BankRbufReserve = QosBankW'(7);
  localparam logic [QosIndexW-1:0] LevelTracker = QosIndexW'(0);
  localparam logic [QosIndexW-1:0] LevelQueue = QosIndexW'(1);

  logic [  NUM_HOSTS-1:0][        WeightW-1:0] weight_q;
  logic [  NUM_HOSTS-1:0][         QuotaW-1:0] tracker_quota_q;
  logic [  NUM_HOSTS-1:0][     RbufQuotaW-1:0] rbuf_quota_q;
  logic [  NUM_HOSTS-1:0][         QuotaW-1:0] tracker_reserve_q;
  logic [  NUM_HOSTS-1:0][     RbufQuotaW-1:0] rbuf_reserve_q;
  logic [ReserveSumW-1:0]                      tracker_reserve_sum_q;
  logic [ReserveSumW-1:0]                      rbuf_reserve_sum_q;
  logic [  NUM_HOSTS-1:0][    ReserveSumW-1:0] tracker_room_q;
  logic [  NUM_HOSTS-1:0][    ReserveSumW-1:0] rbuf_room_q;
  logic [ReserveSumW-1:0]                      tracker_reserve_sum;
  logic [ReserveSumW-1:0]                      rbuf_reserve_sum;
  logic                                        reserve_write;
  logic                                        reserve_changed_q;
  logic                                        sum_changed_q;
  logic [ LoadLevels-1:0][LevelThresholdW-1:0] level_tracker_q;
  logic [ LoadLevels-1:0][LevelThresholdW-1:0] level_queue_q;
  logic [  NUM_HOSTS-1:0]                      enable_q;
  logic [  NUM_HOSTS-1:0][       QosRateW-1:0] rate_q;
  logic [  NUM_HOSTS-1:0][      QosBurstW-1:0] burst_q;
  logic [  NUM_HOSTS-1:0][       ApbDataW-1:0] control_word;

  logic                                        in_window;
  logic [   QosBankW-1:0]                      bank;
  logic [  QosIndexW-1:0]                      index;
  logic                                        host_ok;
  logic                                        regulator_bank;
  logic                                        mapped;
  logic [   ApbDataW-1:0]                      old_word;
  logic [   ApbDataW-1:0]                      new_word;
  logic                                        write_hit;

  // Decode the access
  assign in_window      = ((regs_qos_req.addr & RegWindowMask) == RegQosBase);
  assign bank           = regs_qos_req.addr[QosBankLsb+:QosBankW];
  assign index          = regs_qos_req.addr[QosIndexLsb+:QosIndexW];
  assign host_ok        = (HostCountW'(index) < HostCountW'(NUM_HOSTS));
  assign regulator_bank = (bank == BankRate) || (bank == BankControl);

  always_comb begin
    mapped = 1'b0;
    if (in_window) begin
      if (bank == BankLevel) begin
        mapped = (index == LevelTracker) || (index == LevelQueue);
      end else if (regulator_bank) begin
        mapped = FEATURE_QOS_REG && host_ok;
      end else if ((bank <= BankRbufQuota) || (bank == BankTrackerReserve) ||
                   (bank == BankRbufReserve)) begin
        mapped = host_ok;
      end
    end
  end

  // Read the addressed word
  always_comb begin
    old_word = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (index == QosIndexW'(h)) begin
        case (bank)
          BankWeight:         old_word = ApbDataW'(weight_q[h]);
          BankTrackerQuota:   old_word = ApbDataW'(tracker_quota_q[h]);
          BankRbufQuota:      old_word = ApbDataW'(rbuf_quota_q[h]);
          BankTrackerReserve: old_word = ApbDataW'(tracker_reserve_q[h]);
          BankRbufReserve:    old_word = ApbDataW'(rbuf_reserve_q[h]);
          BankRate:           old_word = ApbDataW'(rate_q[h]);
          BankControl:        old_word = control_word[h];
          default:            old_word = '0;
        endcase
      end
    end
    if (bank == BankLevel) begin
      old_word = (index == LevelTracker) ? ApbDataW'(level_tracker_q) : ApbDataW'(level_queue_q);
    end
    if (!mapped) begin
      old_word = '0;
    end
  end

  // Merge the written bytes
  assign new_word = lane_merge(old_word, regs_qos_req.wdata, regs_qos_req.strb);
  assign write_hit = regs_qos_req.write && mapped;

  assign qos_regs_rsp.hit = (regs_qos_req.read || regs_qos_req.write) && mapped;
  assign qos_regs_rsp.error = 1'b0;
  assign qos_regs_rsp.rdata = old_word;

  // Sum the reserves
  // The room that each host leaves to its own write is formed from these sums.
  // APB writes come at least three cycles apart, so the room of a write already
  // counts the write before it.
  always_comb begin
    tracker_reserve_sum = '0;
    rbuf_reserve_sum    = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      tracker_reserve_sum = tracker_reserve_sum + ReserveSumW'(tracker_reserve_q[h]);
      rbuf_reserve_sum    = rbuf_reserve_sum + ReserveSumW'(rbuf_reserve_q[h]);
    end
  end

  // Track a reserve write through the two stages
  assign reserve_write = write_hit && ((bank == BankTrackerReserve) || (bank == BankRbufReserve));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_changed_q <= 1'b0;
      sum_changed_q     <= 1'b0;
    end else begin
      reserve_changed_q <= reserve_write;
      sum_changed_q     <= reserve_changed_q;
    end
  end

  // Register the sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_reserve_sum_q <= ReserveSumW'(NUM_HOSTS * TrackerReserveReset);
      rbuf_reserve_sum_q    <= ReserveSumW'(NUM_HOSTS * RbufReserveReset);
    end else if (reserve_changed_q) begin
      tracker_reserve_sum_q <= tracker_reserve_sum;
      rbuf_reserve_sum_q    <= rbuf_reserve_sum;
    end
  end

  // Register the room of each host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_room_q <= {NUM_HOSTS{ReserveSumW'(ReqEntries - (NUM_HOSTS - 1) *
                                                TrackerReserveReset)}};
      rbuf_room_q <= {NUM_HOSTS{ReserveSumW'(READ_BUF_SLOTS - (NUM_HOSTS - 1) * RbufReserveReset)}};
    end else if (reserve_changed_q || sum_changed_q) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        tracker_room_q[h] <= ReserveSumW'(ReqEntries) - tracker_reserve_sum_q +
                             ReserveSumW'(tracker_reserve_q[h]);
        rbuf_room_q[h]    <= ReserveSumW'(READ_BUF_SLOTS) - rbuf_reserve_sum_q +
                             ReserveSumW'(rbuf_reserve_q[h]);
      end
    end
  end

  // Per-host registers
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic                   selected;
    logic [ReserveSumW-1:0] tracker_reserve_word;
    logic [ReserveSumW-1:0] rbuf_reserve_word;

    assign selected = write_hit && (index == QosIndexW'(h));

    // Clamp the reserve
    assign tracker_reserve_word = ReserveSumW'(new_word[QuotaW-1:0]);
    assign rbuf_reserve_word    = ReserveSumW'(new_word[RbufQuotaW-1:0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_q[h]          <= WeightW'(1);
        tracker_quota_q[h]   <= QuotaW'(TrackerQuotaReset);
        rbuf_quota_q[h]      <= RbufQuotaW'(RbufQuotaReset);
        tracker_reserve_q[h] <= QuotaW'(TrackerReserveReset);
        rbuf_reserve_q[h]    <= RbufQuotaW'(RbufReserveReset);
      end else if (selected) begin
        if (bank == BankWeight) begin
          weight_q[h] <= new_word[WeightW-1:0];
        end
        if (bank == BankTrackerQuota) begin
          tracker_quota_q[h] <= new_word[QuotaW-1:0];
        end
        if (bank == BankRbufQuota) begin
          rbuf_quota_q[h] <= new_word[RbufQuotaW-1:0];
        end
        if (bank == BankTrackerReserve) begin
          tracker_reserve_q[h] <= (tracker_reserve_word > tracker_room_q[h]) ?
                                  QuotaW'(tracker_room_q[h]) : new_word[QuotaW-1:0];
        end
        if (bank == BankRbufReserve) begin
          rbuf_reserve_q[h] <= (rbuf_reserve_word > rbuf_room_q[h]) ?
                               RbufQuotaW'(rbuf_room_q[h]) : new_word[RbufQuotaW-1:0];
        end
      end
    end

    assign regs_home_qos[h].tracker_quota = tracker_quota_q[h];
    assign regs_home_qos[h].rbuf_quota = rbuf_quota_q[h];
    assign regs_home_qos[h].tracker_reserve = tracker_reserve_q[h];
    assign regs_home_qos[h].rbuf_reserve = rbuf_reserve_q[h];
    assign regs_home_qos[h].weight = weight_q[h];

    assign control_word[h] = (ApbDataW'(burst_q[h]) << ControlBurstLsb) |
                             (ApbDataW'(enable_q[h]) << ControlEnableBit);

    if (FEATURE_QOS_REG) begin : g_regulator
      logic [QosRateW-1:0] rate_word;

      // Store a rate above one line as one line
      assign rate_word = (new_word > OneLineWord) ? RateReset : new_word[QosRateW-1:0];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rate_q[h]   <= RateReset;
          burst_q[h]  <= BurstReset;
          enable_q[h] <= 1'b0;
        end else if (selected) begin
          if (bank == BankRate) begin
            rate_q[h] <= rate_word;
          end
          if (bank == BankControl) begin
            burst_q[h]  <= new_word[ControlBurstLsb+:QosBurstW];
            enable_q[h] <= new_word[ControlEnableBit];
          end
        end
      end

      assign regs_host_reg[h] = '{enable: enable_q[h], rate: rate_q[h], burst: burst_q[h]};
    end else begin : g_no_regulator
      assign rate_q[h]        = '0;
      assign burst_q[h]       = '0;
      assign enable_q[h]      = 1'b0;
      assign regs_host_reg[h] = '0;
    end
  end

  // Load-level thresholds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_tracker_q <= {Level3Reset, Level2Reset, Level1Reset};
      level_queue_q   <= {Level3Reset, Level2Reset, Level1Reset};
    end else if (write_hit && (bank == BankLevel)) begin
      if (index == LevelTracker) begin
        level_tracker_q <= new_word[LevelWordW-1:0];
      end
      if (index == LevelQueue) begin
        level_queue_q <= new_word[LevelWordW-1:0];
      end
    end
  end

  assign regs_home_level.tracker     = level_tracker_q;
  assign regs_home_level.media_queue = level_queue_q;

  // Unused address and data bits
  logic unused_regs_qos;
  assign unused_regs_qos = ^{
    regs_qos_req.addr[ApbAddrW-1:QosWindowLsb],
    regs_qos_req.addr[QosIndexLsb-1:0],
    new_word[ApbDataW-1:LevelWordW]
  };

endmodule
