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

  // Request heads popped by the arbiter
  input  logic          [   NUM_HOSTS-1:0]     arb_rquota_pop,
  input  opcode_e       [   NUM_HOSTS-1:0]     xbar_rquota_opcode,

  // Slots taken at AR
  input  logic                                 disp_rquota_slot_take,
  input  logic          [       HostW-1:0]     disp_rquota_slot_host,
  input  logic                                 disp_rquota_slot_background,

  // Forwarded reads, each taking a slot
  input  logic                                 trk_rquota_fwd_valid,
  input  logic          [       HostW-1:0]     trk_rquota_fwd_host,

  // Slots given back
  input  logic          [   NUM_HOSTS-1:0]     buf_rquota_fill_free,
  input  logic          [   NUM_HOSTS-1:0]     buf_rquota_read_free,

  // DRS formed by the tracker, for reads that leave without a slot
  input  logic                                 trk_rquota_drs_valid,
  input  logic          [       HostW-1:0]     trk_rquota_drs_host,

  // Hosts whose reads the arbiter must not take
  output logic          [   NUM_HOSTS-1:0]     rquota_arb_full
);

  logic [NUM_HOSTS-1:0][    UseW-1:0] quota_q;
  logic [NUM_HOSTS-1:0][   HeldW-1:0] held_q;
  logic [NUM_HOSTS-1:0][PendingW-1:0] pending_q;
  logic [NUM_HOSTS-1:0]               full_q;
  logic [NUM_HOSTS-1:0]               read_take;
  logic [NUM_HOSTS-1:0]               slot_take;
  logic [NUM_HOSTS-1:0]               read_drop;

  // Decode the events per host. A host read takes a slot at its AR or at its
  // forward, and a DRS formed by the tracker drops a read that never took one.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_event
    assign read_take[h] = arb_rquota_pop[h] && (xbar_rquota_opcode[h] == OP_RD);
    assign slot_take[h] = (disp_rquota_slot_take && !disp_rquota_slot_background &&
                           (disp_rquota_slot_host == HostW'(h))) ||
                          (trk_rquota_fwd_valid && (trk_rquota_fwd_host == HostW'(h)));
    assign read_drop[h] = trk_rquota_drs_valid && (trk_rquota_drs_host == HostW'(h));
  end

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

    assign held_next    = held_q[h] + HeldW'(slot_take[h]) -
                          HeldW'(buf_rquota_fill_free[h]) - HeldW'(buf_rquota_read_free[h]);
    assign pending_kept = pending_q[h] - PendingW'(slot_take[h]) -
                          PendingW'(read_drop[h]);
    assign use_kept     = CompareW'(held_next) + CompareW'(pending_kept);
    assign use_taken    = use_kept + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[h]    <= '0;
        pending_q[h] <= '0;
        full_q[h]    <= 1'b0;
      end else if (read_take[h]) begin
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
