// Round-robin arbiter proof

module lpc_rr_arb_formal #(
  parameter  int unsigned N      = 4,
  localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned WaitW  = $clog2(N + 1)
) (
  input logic         clk,
  input logic         rst_n,
  input logic [N-1:0] req,
  input logic         advance
);

  logic [     N-1:0] grant;
  logic              grant_valid;
  logic [IndexW-1:0] grant_index;
  logic              first_q = 1'b1;

  lpc_rr_arb #(
    .N(N)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_valid(grant_valid),
    .grant_index(grant_index)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Check the grant
  always_comb begin
    if (rst_n) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~req) == '0);
      assert (grant_valid == (req != '0));
      assert (!grant_valid || grant[grant_index]);
    end
  end

  // Count passing grants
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

    always_comb begin
      if (rst_n) begin
        assert (passed_q <= WaitW'(N - 1));
      end
    end
  end

endmodule
