// Crossbar queue for one source and destination pair

module lpc_xbar_queue #(
  parameter  int unsigned WIDTH     = 8,
  parameter  int unsigned DEPTH     = 2,
  parameter  int unsigned PAYLOAD_W = 0,
  localparam int unsigned LevelW    = $clog2(DEPTH + 1)
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push,
  input  logic [WIDTH-1:0] push_data,
  input  logic             pop,
  output logic             head_valid,
  output logic [WIDTH-1:0] head,
  output logic             room
);

  logic              full;
  logic              empty;
  // Level for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LevelW-1:0] level;
  /* verilator lint_on UNUSEDSIGNAL */

  lpc_fifo #(
    .WIDTH    (WIDTH),
    .DEPTH    (DEPTH),
    .PAYLOAD_W(PAYLOAD_W)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (head),
    .full     (full),
    .empty    (empty),
    .level    (level)
  );

  assign head_valid = !empty;
  assign room       = !full;

endmodule
