// Round-robin arbiter

module lpc_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic [     N-1:0] req,
  input  logic              advance,
  output logic [     N-1:0] grant,
  output logic              grant_valid,
  output logic [IndexW-1:0] grant_index
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = req & mask_q;

  // Pick the lowest request at or above the pointer, else the lowest overall
  always_comb begin
    masked_grant = masked_req & ~(masked_req - 1'b1);
    plain_grant  = req & ~(req - 1'b1);
    grant        = (masked_req != '0) ? masked_grant : plain_grant;
    grant_valid  = (req != '0);
    grant_index  = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = IndexW'(i);
      end
    end
  end

  // Move the pointer past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
