// Simulation model of the ASAP7 fakeram7_256x32 macro

module fakeram7_256x32 (
  input  logic        clk,
  output logic [31:0] rd_out,
  input  logic        we_in,
  input  logic        ce_in,
  input  logic [ 7:0] addr_in,
  input  logic [31:0] wd_in
);

  logic [31:0] mem_q[256];
  logic [31:0] random_word;

  // Draw a new word every cycle
`ifdef SYNTHESIS
  // Yosys has no random source. The x word becomes a free input in the proofs.
  assign random_word = 'x;
`else
  always_ff @(posedge clk) begin
    random_word <= 32'({$urandom, $urandom});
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
