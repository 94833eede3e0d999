// Credit counter of a channel sender

module lpc_credit_tx #(
  parameter int unsigned MAX_CREDITS = 64,
  localparam int unsigned CountW = $clog2(MAX_CREDITS + 1)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              credit_in,
  input  logic              consume,
  output logic              available,
  output logic [CountW-1:0] count_q
);

  assign available = (count_q != '0);

  // Count returned and spent credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (credit_in != consume) begin
      count_q <= credit_in ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

endmodule
