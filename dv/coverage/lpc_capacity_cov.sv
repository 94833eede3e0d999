// Extent table cover points

module lpc_capacity_cov
  import lpc_pkg::*;
#(
  parameter  int unsigned TABLE_DEPTH = 2048,
  localparam int unsigned AddrW       = $clog2(TABLE_DEPTH),
  localparam int unsigned CountW      = $clog2(TABLE_DEPTH + 1)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             write,
  input logic [AddrW-1:0] address,
  input extent_state_e    state
);

  // Shadow of the state column, kept over reset like the table RAM
  extent_state_e              shadow[TABLE_DEPTH];
  logic          [CountW-1:0] count [4];

  initial begin
    foreach (shadow[i]) shadow[i] = EXT_FREE;
    count[EXT_FREE]       = CountW'(TABLE_DEPTH);
    count[EXT_ALLOCATED]  = '0;
    count[EXT_RELEASING]  = '0;
    count[EXT_SANITIZING] = '0;
  end

  // Count extents by state
  always @(posedge clk) begin
    if (write && (shadow[address] != state)) begin
      count[shadow[address]] <= count[shadow[address]] - 1'b1;
      count[state]           <= count[state] + 1'b1;
      shadow[address]        <= state;
    end
  end

  // Reset in each state
  reset_allocated : cover property (@(posedge clk)
    rst_n && (count[EXT_ALLOCATED] != '0) ##1 !rst_n);
  reset_releasing : cover property (@(posedge clk)
    rst_n && (count[EXT_RELEASING] != '0) ##1 !rst_n);
  reset_sanitizing : cover property (@(posedge clk)
    rst_n && (count[EXT_SANITIZING] != '0) ##1 !rst_n);

endmodule
