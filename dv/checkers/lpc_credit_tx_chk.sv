// Credit sender checker

module lpc_credit_tx_chk #(
  parameter int unsigned MAX_CREDITS = 64,
  localparam int unsigned CountW = $clog2(MAX_CREDITS + 1)
) (
  input logic              clk,
  input logic              rst_n,
  input logic              credit_in,
  input logic              consume,
  input logic              available,
  input logic [CountW-1:0] count_q
);

  // Spend only what was returned
  a_no_spend_without_credit :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> available)
  else $error("%m: transfer without a credit");

  // Never hold more than the maximum
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= MAX_CREDITS)
  else $error("%m: %0d credits above the maximum %0d", count_q, MAX_CREDITS);

  a_no_excess_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    (credit_in && !consume) |-> (count_q < CountW'(MAX_CREDITS)))
  else $error("%m: credit returned while holding the maximum");

  a_available_flag :
  assert property (@(posedge clk) disable iff (!rst_n) available == (count_q != '0))
  else $error("%m: available flag disagrees with count %0d", count_q);

endmodule
