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

  // One access a cycle, output held on a write and while idle
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
