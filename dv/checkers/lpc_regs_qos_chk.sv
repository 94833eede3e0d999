// QoS register checker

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
