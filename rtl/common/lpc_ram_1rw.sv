// RAM wrapper, one shared read-write port

module lpc_ram_1rw #(
  parameter  int unsigned WIDTH = 32,
  parameter  int unsigned DEPTH = 64,
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             en,
  input  logic             wr,
  input  logic [AddrW-1:0] addr,
  input  logic [WIDTH-1:0] wr_data,
  output logic [WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Access the array
  always_ff @(posedge clk) begin
    if (en) begin
      if (wr) begin
        mem_q[addr] <= wr_data;
      end else begin
        rd_data <= mem_q[addr];
      end
    end
  end

endmodule
