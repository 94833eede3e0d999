// FIFO checker

module lpc_fifo_chk #(
  parameter  int unsigned DEPTH  = 2,
  localparam int unsigned LevelW = $clog2(DEPTH + 1),
  localparam int unsigned PtrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              clk,
  input logic              rst_n,
  input logic              push,
  input logic              pop,
  input logic              full,
  input logic              empty,
  input logic [LevelW-1:0] level,
  input logic              store_write,
  input logic              store_read,
  input logic [  PtrW-1:0] wr_ptr,
  input logic [  PtrW-1:0] rd_ptr
);

  // Overflow and underflow
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("%m: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("%m: pop while empty");

  // Level and flags
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) <= DEPTH)
  else $error("%m: level %0d above depth %0d", level, DEPTH);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (level == LevelW'(DEPTH)))
  else $error("%m: full flag disagrees with level %0d", level);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (level == '0))
  else $error("%m: empty flag disagrees with level %0d", level);

  // Level follows push and pop
  logic [LevelW-1:0] level_next;

  assign level_next = push ? level + 1'b1 : level - 1'b1;

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) (push != pop) |=> level == $past(level_next))
  else $error("%m: level did not follow push and pop");

  a_level_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (push == pop) |=> $stable(level))
  else $error("%m: level changed without push or pop");

  // No slot written and read in one cycle
  // A RAM-backed FIFO relies on this, because the RAM wrapper bypasses the
  // written word on a same-address read.
  a_no_slot_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(store_write && store_read && (wr_ptr == rd_ptr)))
  else $error("%m: slot %0d written and read in one cycle", wr_ptr);

endmodule
