// Round-robin arbiter checker

module lpc_rr_arb_chk #(
  parameter int unsigned N = 4,
  localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned WaitW = $clog2(N + 1)
) (
  input logic              clk,
  input logic              rst_n,
  input logic [     N-1:0] req,
  input logic              advance,
  input logic [     N-1:0] grant,
  input logic              grant_valid,
  input logic [IndexW-1:0] grant_index
);

  // Grant one requester
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("%m: grant %b is not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("%m: grant %b without request %b", grant, req);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid == (req != '0) && grant_valid == (grant != '0))
  else $error("%m: grant_valid disagrees with request %b", req);

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index])
  else $error("%m: grant_index %0d disagrees with grant %b", grant_index, grant);

  // Count grants to others
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WaitW-1:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!req[i] || (advance && grant[i])) begin
        passed_q <= '0;
      end else if (advance && grant_valid) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_no_starvation :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q < WaitW'(N))
    else $error("%m: requester %0d passed over %0d times", i, passed_q);
  end

endmodule
