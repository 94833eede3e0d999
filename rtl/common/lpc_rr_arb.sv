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
  logic [N-1:0] mask_next;

  // Set every bit at and above the lowest set bit, in log2(N) OR levels
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // Move every bit up by one place, written as a loop so that N = 1 needs no shift
  function automatic logic [N-1:0] shift_up(logic [N-1:0] bits);
    logic [N-1:0] result;
    result = '0;
    for (int unsigned i = 1; i < N; i++) begin
      result[i] = bits[i-1];
    end
    return result;
  endfunction

  // Keep the lowest bit
  function automatic logic [N-1:0] lowest_one(logic [N-1:0] bits);
    return bits & ~shift_up(prefix_or(bits));
  endfunction

  assign masked_req = req & mask_q;

  // Pick the lowest request at or above the pointer, else the lowest overall
  always_comb begin
    masked_grant = lowest_one(masked_req);
    plain_grant  = lowest_one(req);
    grant        = (masked_req != '0) ? masked_grant : plain_grant;
    grant_valid  = (req != '0);
  end

  // Encode the grant
  always_comb begin
    grant_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_index = grant_index | (grant[i] ? IndexW'(i) : '0);
    end
  end

  // Move past the winner
  assign mask_next = shift_up(prefix_or(grant));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= mask_next;
    end
  end

endmodule
