// Read-buffer reserve checker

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
