// Regulator checker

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
