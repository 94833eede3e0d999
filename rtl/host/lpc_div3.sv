// Constant division by three

module lpc_div3 #(
  parameter  int unsigned WIDTH = 32,
  localparam int unsigned RemW  = 2
) (
  input  logic [WIDTH-1:0] dividend,
  output logic [WIDTH-1:0] quotient,
  output logic [ RemW-1:0] remainder
);

  localparam int unsigned Levels = $clog2(WIDTH);

  // Residues modulo three, each in 0 to 2
  function automatic logic [RemW-1:0] add_mod3(logic [RemW-1:0] a, logic [RemW-1:0] b);
    logic [RemW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= (RemW + 1)'(3)) ? RemW'(sum - (RemW + 1)'(3)) : sum[RemW-1:0];
  endfunction

  function automatic logic [RemW-1:0] double_mod3(logic [RemW-1:0] a);
    return {a[0], a[1]};
  endfunction

  logic [RemW-1:0] suffix_rem[WIDTH];

  // Reduce every suffix dividend[WIDTH-1:i] modulo three with a prefix tree.
  // Spans meet with weight 2 at the first level and weight 1 above, because
  // 2^(2^l) mod 3 is 1 for every l above zero.
  always_comb begin
    logic [RemW-1:0] level_rem[WIDTH];
    logic [RemW-1:0] next_rem [WIDTH];
    for (int unsigned i = 0; i < WIDTH; i++) begin
      level_rem[i] = {1'b0, dividend[i]};
    end
    for (int unsigned l = 0; l < Levels; l++) begin
      for (int unsigned i = 0; i < WIDTH; i++) begin
        if (i + (1 << l) < WIDTH) begin
          next_rem[i] = add_mod3((l == 0) ? double_mod3(level_rem[i+(1<<l)]) : level_rem[i+(1<<l)],
                                 level_rem[i]);
        end else begin
          next_rem[i] = level_rem[i];
        end
      end
      level_rem = next_rem;
    end
    suffix_rem = level_rem;
  end

  // Form the quotient bits
  always_comb begin
    logic [RemW-1:0] upper_rem;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      upper_rem   = (i + 1 < WIDTH) ? suffix_rem[i+1] : 2'd0;
      quotient[i] = (upper_rem == 2'd2) || ((upper_rem == 2'd1) && dividend[i]);
    end
  end

  assign remainder = suffix_rem[0];

endmodule
