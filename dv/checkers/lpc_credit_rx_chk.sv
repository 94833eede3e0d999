// Credit receiver checker

module lpc_credit_rx_chk #(
  parameter  int unsigned DEPTH  = 8,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input logic              clk,
  input logic              rst_n,
  input logic              enable,
  input logic              release_slot,
  input logic              credit_out,
  input logic [CountW-1:0] pending_q
);

  // Credits only when owed
  a_credit_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) credit_out |-> (enable && (pending_q != '0)))
  else $error("%m: credit returned while disabled or none owed");

  a_credit_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (enable && (pending_q != '0)) |-> credit_out)
  else $error("%m: owed credit held back while enabled");

  // Never owe more than the buffer
  a_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_q) <= DEPTH)
  else $error("%m: %0d credits owed above depth %0d", pending_q, DEPTH);

  a_no_extra_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(release_slot && (pending_q == CountW'(DEPTH))))
  else $error("%m: slot released while the whole buffer is owed");

endmodule
