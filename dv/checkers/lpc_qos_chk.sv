// QoS checkers

module lpc_qos_regulator_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned REQ_CREDITS = 16,
  localparam int unsigned ReqCountW   = $clog2(REQ_CREDITS + 1),
  localparam int unsigned TokenW      = QosBurstW + 16
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 enable_q,
  input logic [TokenW-1:0]    tokens_q,
  input logic [TokenW-1:0]    capacity_q,
  input logic [ReqCountW-1:0] port_reg_owed,
  input logic                 port_reg_credit,
  input logic                 reg_port_allow,
  input logic [LoadW-1:0]     reg_port_load
);

  localparam logic [TokenW-1:0] TwoLines = TokenW'(2) << 16;

  // Credit only when owed
  a_credit_allowed : assert property (@(posedge clk) disable iff (!rst_n)
    port_reg_credit |-> reg_port_allow && port_reg_owed != '0)
  else $error("%m: REQ credit returned without a token");

  // The bucket grows only up to its capacity, or below two lines while a host
  // waits. A bucket above a lowered capacity may only shrink.
  a_bucket_growth : assert property (@(posedge clk) disable iff (!rst_n)
    enable_q && $past(enable_q) && tokens_q > $past(tokens_q) |->
      tokens_q <= $past(capacity_q) || tokens_q < TwoLines)
  else $error("%m: bucket grew to %0h tokens, capacity %0h", tokens_q, $past(capacity_q));

  // Disabled regulator is idle
  a_disabled_level : assert property (@(posedge clk) disable iff (!rst_n)
    !enable_q |=> reg_port_load == '0)
  else $error("%m: disabled regulator reports level %0d", reg_port_load);

  a_disabled_allow : assert property (@(posedge clk) disable iff (!rst_n)
    !enable_q |-> reg_port_allow)
  else $error("%m: disabled regulator withholds credits");

endmodule

module lpc_home_reserve_chk #(
  parameter  int unsigned NUM_HOSTS = 4,
  parameter  int unsigned CAPACITY  = 64,
  parameter  int unsigned FREE_W    = 2,
  parameter  int unsigned COUNT_W   = 13,
  parameter  int unsigned BACKGROUND_RESERVE = 0
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic [NUM_HOSTS-1:0]               unit_take,
  input logic [NUM_HOSTS-1:0][FREE_W-1:0]   unit_free,
  input logic                               background_take,
  input logic [FREE_W-1:0]                  background_free,
  input logic [NUM_HOSTS-1:0]               reserve_full,
  input logic                               background_full,
  input logic [COUNT_W-1:0]                 background_use_q,
  input logic [NUM_HOSTS-1:0][COUNT_W-1:0]  use_q,
  input logic [NUM_HOSTS-1:0][COUNT_W-1:0]  applied_q,
  input logic [NUM_HOSTS-1:0][COUNT_W-1:0]  reserve_q,
  input logic [NUM_HOSTS-1:0]               below_reserve_q,
  input logic                               pool_take,
  input logic                               raise_step,
  input logic                               pool_open
);

  int unsigned committed;

  // Sum held and reserved units
  always_comb begin
    committed = (32'(background_use_q) > BACKGROUND_RESERVE) ? 32'(background_use_q) :
                                                               BACKGROUND_RESERVE;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      committed += (use_q[h] > applied_q[h]) ? 32'(use_q[h]) : 32'(applied_q[h]);
    end
  end

  // One unit per cycle, never to a host that may not take one
  a_take_onehot : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({unit_take, background_take}))
  else $error("%m: more than one unit taken in a cycle");

  a_take_allowed : assert property (@(posedge clk) disable iff (!rst_n)
    (unit_take & reserve_full) == '0 && !(background_take && background_full))
  else $error("%m: unit taken by a host at its quota, reserve and pool, or by background");

  a_background_free_held : assert property (@(posedge clk) disable iff (!rst_n)
    32'(background_free) <= 32'(background_use_q))
  else $error("%m: background gave back %0d units while holding %0d", background_free,
              background_use_q);

  // The pool is never overdrawn, so every unused reserve is free
  a_pool_never_negative : assert property (@(posedge clk) disable iff (!rst_n)
    committed <= CAPACITY)
  else $error("%m: hosts hold or reserve %0d units of %0d", committed, CAPACITY);

  // Background takes above its own reserve come from the open pool, and one
  // within it is always possible
  logic background_below;

  if (BACKGROUND_RESERVE > 0) begin : g_background_reserve
    assign background_below = (32'(background_use_q) < BACKGROUND_RESERVE);
  end else begin : g_no_background_reserve
    assign background_below = 1'b0;
  end

  a_background_pool_take : assert property (@(posedge clk) disable iff (!rst_n)
    background_take && !background_below |-> pool_take && pool_open)
  else $error("%m: background drew on the pool uncounted or while it was closed");

  a_background_reserve_open : assert property (@(posedge clk) disable iff (!rst_n)
    background_below |-> !background_full)
  else $error("%m: background held back below its own reserve");

  // A raise step and a pool take never share a cycle
  a_pool_one_consumer : assert property (@(posedge clk) disable iff (!rst_n)
    !(pool_take && raise_step))
  else $error("%m: raise step and pool take in one cycle");

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    // Give back held units only
    a_free_held : assert property (@(posedge clk) disable iff (!rst_n)
      32'(unit_free[h]) <= 32'(use_q[h]))
    else $error("%m: host %0d gave back %0d units while holding %0d", h, unit_free[h],
                use_q[h]);

    // Pool use above the reserve
    a_pool_take_counted : assert property (@(posedge clk) disable iff (!rst_n)
      unit_take[h] && !below_reserve_q[h] |-> pool_take)
    else $error("%m: host %0d drew on the pool uncounted", h);

    // An applied reserve rises one unit per step and never past its register
    a_raise_step : assert property (@(posedge clk) disable iff (!rst_n)
      32'(applied_q[h]) <= 32'($past(applied_q[h])) + 1)
    else $error("%m: host %0d reserve rose by more than one unit", h);

    a_applied_bound : assert property (@(posedge clk) disable iff (!rst_n)
      applied_q[h] > $past(applied_q[h]) |-> applied_q[h] <= $past(reserve_q[h]))
    else $error("%m: host %0d reserve applied past its register", h);
  end

endmodule

module lpc_home_level_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES  = 64,
  parameter  int unsigned QUEUE_ENTRIES = HOME_ENTRIES,
  parameter  int unsigned SPARE_ENTRIES = 0,
  localparam int unsigned CountW        = $clog2(HOME_ENTRIES + SPARE_ENTRIES + 1),
  localparam int unsigned QueuedW       = $clog2(QUEUE_ENTRIES + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic [ CountW-1:0] trk_level_free_count,
  input logic [QueuedW-1:0] disp_level_queued,
  input logic [  LoadW-1:0] level_rsp_load
);

  // Occupancy within capacity
  a_counts_bound : assert property (@(posedge clk) disable iff (!rst_n)
    32'(trk_level_free_count) <= HOME_ENTRIES + SPARE_ENTRIES &&
    32'(disp_level_queued) <= QUEUE_ENTRIES)
  else $error("%m: occupancy out of range, free %0d queued %0d", trk_level_free_count,
              disp_level_queued);

  // Level follows occupancy
  a_level_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(level_rsp_load))
  else $error("%m: load level unknown");

endmodule

module lpc_rbuf_reserve_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned HOME_ENTRIES   = 64,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  parameter  int unsigned TRACKER_USE_W  = 13,
  parameter  int unsigned RBUF_USE_W     = 10
) (
  input logic                                     clk,
  input logic                                     rst_n,
  input logic [NUM_HOSTS-1:0][TRACKER_USE_W-1:0]  tracker_use_q,
  input logic [NUM_HOSTS-1:0][RBUF_USE_W-1:0]     rbuf_use_q,
  input logic [TRACKER_USE_W-1:0]                 tracker_bg_use_q,
  input logic [HOME_ENTRIES-1:0]                  owned_q,
  input logic [READ_BUF_SLOTS-1:0]                slot_free_q,
  input logic                                     host_rd_push,
  input logic                                     host_ar_from_queue,
  input logic                                     pipe_arb_busy,
  input logic                                     tracker_busy,
  input logic [NUM_HOSTS-1:0]                     home_xbar_req_pop,
  input logic                                     home_san_bg_ready
);

  localparam int unsigned IdleCycles = 8;

  int unsigned tracker_use;
  int unsigned rbuf_use;
  int unsigned entries_owned;
  int unsigned slots_used;
  int unsigned queued_q;
  int unsigned idle_q;
  logic        home_idle;

  // Held against quota units
  always_comb begin
    tracker_use   = 32'(tracker_bg_use_q);
    rbuf_use      = 0;
    entries_owned = 0;
    slots_used    = 0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      tracker_use += 32'(tracker_use_q[h]);
      rbuf_use    += 32'(rbuf_use_q[h]);
    end
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      entries_owned += 32'(owned_q[e]);
    end
    for (int unsigned s = 0; s < READ_BUF_SLOTS; s++) begin
      slots_used += 32'(!slot_free_q[s]);
    end
  end

  // Host reads queued for AR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= 0;
    end else begin
      queued_q <= queued_q + 32'(host_rd_push) - 32'(host_ar_from_queue);
    end
  end

  // Every entry counted
  a_entries_counted : assert property (@(posedge clk) disable iff (!rst_n)
    entries_owned <= tracker_use)
  else $error("%m: %0d entries held, %0d counted", entries_owned, tracker_use);

  // Slots in use and queued reads fit in the room that the units count, so a
  // queued read always finds a free slot
  a_read_finds_slot : assert property (@(posedge clk) disable iff (!rst_n)
    slots_used + queued_q <= rbuf_use)
  else $error("%m: %0d slots used and %0d reads queued, %0d units counted", slots_used,
              queued_q, rbuf_use);

  // Units back when idle
  assign home_idle = !pipe_arb_busy && !tracker_busy && (home_xbar_req_pop == '0) &&
                     !home_san_bg_ready && (slots_used == 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 0;
    end else if (!home_idle) begin
      idle_q <= 0;
    end else if (idle_q < IdleCycles) begin
      idle_q <= idle_q + 1;
    end
  end

  a_units_returned : assert property (@(posedge clk) disable iff (!rst_n)
    idle_q >= IdleCycles |-> tracker_use == 0 && rbuf_use == 0)
  else $error("%m: idle home still counts %0d entries and %0d slots", tracker_use, rbuf_use);

endmodule

module lpc_regs_qos_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 4,
  parameter int unsigned TRACKER_ENTRIES = 64,
  parameter int unsigned READ_BUF_SLOTS  = 64
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input reg_req_t                              regs_qos_req,
  input logic [NUM_HOSTS-1:0][QuotaW-1:0]      tracker_reserve_q,
  input logic [NUM_HOSTS-1:0][RbufQuotaW-1:0]  rbuf_reserve_q
);

  int unsigned tracker_sum;
  int unsigned rbuf_sum;

  always_comb begin
    tracker_sum = 0;
    rbuf_sum    = 0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      tracker_sum += 32'(tracker_reserve_q[h]);
      rbuf_sum    += 32'(rbuf_reserve_q[h]);
    end
  end

  // Reserves fit each home
  a_reserves_fit : assert property (@(posedge clk) disable iff (!rst_n)
    tracker_sum <= TRACKER_ENTRIES && rbuf_sum <= READ_BUF_SLOTS)
  else $error("%m: reserves add up to %0d entries and %0d slots", tracker_sum, rbuf_sum);

  // The clamp reads registered room, which the APB port's pace keeps up to date
  a_write_spacing : assert property (@(posedge clk) disable iff (!rst_n)
    regs_qos_req.write |-> ##1 !regs_qos_req.write ##1 !regs_qos_req.write)
  else $error("%m: QoS writes closer than three cycles");

endmodule
