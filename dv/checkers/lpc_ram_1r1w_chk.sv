// 1R1W RAM wrapper checker

module lpc_ram_1r1w_chk #(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = 64,
  parameter  bit          READ_HOLD = 1'b1,
  localparam int unsigned AddrW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic             clk,
  input logic             wr_en,
  input logic [AddrW-1:0] wr_addr,
  input logic [WIDTH-1:0] wr_data,
  input logic             rd_en,
  input logic [AddrW-1:0] rd_addr,
  input logic [WIDTH-1:0] rd_data
);

  // Mark the first read
  // The wrapper has no reset, and its read data is undefined until then.
  logic read_started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_started_q <= 1'b1;
    end
  end

  // Same-address read and write
  // Without the hold such a read is not allowed, and the checker of each user
  // asserts that rule, because this one has no reset and users drive random
  // enables before their first reset.
  logic collision;

  assign collision = rd_en && wr_en && (rd_addr == wr_addr);

  if (READ_HOLD) begin : g_hold
    a_collision_new_word :
    assert property (@(posedge clk) collision |=> rd_data == $past(wr_data))
    else $error("%m: same-address read missed the written word");

    // Hold to the next read
    a_hold :
    assert property (@(posedge clk) read_started_q && !rd_en |=> $stable(rd_data))
    else $error("%m: read data changed without a read");
  end

endmodule
