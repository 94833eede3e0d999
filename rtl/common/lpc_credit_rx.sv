// Credit return of a channel receiver

module lpc_credit_rx #(
  parameter  int unsigned DEPTH  = 8,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              enable,
  input  logic              release_slot,
  output logic              credit_out,
  output logic [CountW-1:0] pending_q
);

  logic [CountW-1:0] pending_next;

  assign credit_out = enable && (pending_q != '0);

  // Return one credit per cycle
  // The whole buffer is owed out of reset, so the sender starts with no credit.
  always_comb begin
    pending_next = pending_q;
    if (release_slot) begin
      pending_next = pending_next + 1'b1;
    end
    if (credit_out) begin
      pending_next = pending_next - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= CountW'(DEPTH);
    end else if (release_slot != credit_out) begin
      pending_q <= pending_next;
    end
  end

endmodule
