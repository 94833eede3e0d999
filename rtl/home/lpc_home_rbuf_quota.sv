// Per-host read-buffer quota of a home

module lpc_home_rbuf_quota
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned HOME_ENTRIES   = 64,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  localparam int unsigned UseW           = RbufQuotaW + 1,
  localparam int unsigned HeldW          = $clog2(READ_BUF_SLOTS + 1),
  localparam int unsigned PendingW       = $clog2(HOME_ENTRIES + 8 + 1),
  localparam int unsigned SumW           = ((HeldW > PendingW) ? HeldW : PendingW) + 1,
  localparam int unsigned CompareW       = (SumW > UseW) ? SumW : UseW
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  qos_host_cfg_t [   NUM_HOSTS-1:0]     regs_home_qos,

  // Host reads taken by the arbiter
  input  logic          [   NUM_HOSTS-1:0]     arb_rquota_take,

  // Slots taken by host reads, at AR or at a forward, and slots given back
  input  logic          [   NUM_HOSTS-1:0]     buf_rquota_slot_take,
  input  logic          [   NUM_HOSTS-1:0]     buf_rquota_fill_free,
  input  logic          [   NUM_HOSTS-1:0]     buf_rquota_read_free,

  // Host reads answered by the tracker without a slot
  input  logic          [   NUM_HOSTS-1:0]     trk_rquota_drop,

  // Hosts whose reads the arbiter must not take
  output logic          [   NUM_HOSTS-1:0]     rquota_arb_full
);

  logic [NUM_HOSTS-1:0][    UseW-1:0] quota_q;
  logic [NUM_HOSTS-1:0][   HeldW-1:0] held_q;
  logic [NUM_HOSTS-1:0][PendingW-1:0] pending_q;
  logic [NUM_HOSTS-1:0]               full_q;

  // Register the quotas, 0 counts as 1, and hold no host back out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_q <= '1;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        quota_q[h] <= (regs_home_qos[h].rbuf_quota == '0) ? UseW'(1)
                                                          : UseW'(regs_home_qos[h].rbuf_quota);
      end
    end
  end

  // Count the slots held and the taken reads still without a slot. A slot
  // take moves a read from one count to the other and leaves the sum alone.
  // Both outcomes of the arbiter take are compared from registered state.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic [   HeldW-1:0] held_next;
    logic [PendingW-1:0] pending_kept;
    logic [CompareW-1:0] use_kept;
    logic [CompareW-1:0] use_taken;

    assign held_next    = held_q[h] + HeldW'(buf_rquota_slot_take[h]) -
                          HeldW'(buf_rquota_fill_free[h]) - HeldW'(buf_rquota_read_free[h]);
    assign pending_kept = pending_q[h] - PendingW'(buf_rquota_slot_take[h]) -
                          PendingW'(trk_rquota_drop[h]);
    assign use_kept     = CompareW'(held_next) + CompareW'(pending_kept);
    assign use_taken    = use_kept + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[h]    <= '0;
        pending_q[h] <= '0;
        full_q[h]    <= 1'b0;
      end else if (arb_rquota_take[h]) begin
        held_q[h]    <= held_next;
        pending_q[h] <= pending_kept + 1'b1;
        full_q[h]    <= (use_taken >= CompareW'(quota_q[h]));
      end else begin
        held_q[h]    <= held_next;
        pending_q[h] <= pending_kept;
        full_q[h]    <= (use_kept >= CompareW'(quota_q[h]));
      end
    end
  end

  assign rquota_arb_full = full_q;

endmodule
