// Simulation model of the ASAP7 fakeram7_2048x39 macro

module fakeram7_2048x39 (
  input  logic        clk,
  output logic [38:0] rd_out,
  input  logic        we_in,
  input  logic        ce_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in
);

  logic [38:0] mem_q[2048];
  logic [38:0] random_word;

  // Draw a new word every cycle
`ifdef SYNTHESIS
  // Yosys has no random source. The x word becomes a free input in the proofs.
  assign random_word = 'x;
`else
  always_ff @(posedge clk) begin
    random_word <= 39'({$urandom, $urandom});
  end
`endif

  // Write the addressed word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // Read data is valid only after a read, and random after a write or an
  // idle cycle, as the platform's model leaves it undefined there
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= random_word;
    end
  end

endmodule
