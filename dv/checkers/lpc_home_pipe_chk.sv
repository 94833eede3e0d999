// Home pipeline checker

module lpc_home_pipe_chk
  import lpc_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic p1_stall,
  input logic p1_valid_q,
  input logic arb_pipe_valid_p0,
  input logic p2_disp_valid,
  input logic p3_disp_valid,
  input logic skid_valid_q,
  input logic p3_turn_q,
  input logic pipe_sf_read_p1,
  input logic p2_turn
);

  // The skid register takes one op, and a P3 op never meets a P2 op and a full skid
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(skid_valid_q && p2_disp_valid && p3_disp_valid))
  else $error("%m: dispatch skid overflow");

  // Nothing enters P0 while P1 holds its op
  a_hold_blocks_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) p1_stall |-> !arb_pipe_valid_p0)
  else $error("%m: op entered while P1 was stalled");

  a_stall_keeps_op :
  assert property (@(posedge clk) disable iff (!rst_n) p1_stall |=> p1_valid_q)
  else $error("%m: stalled op left P1");

  logic unused_chk;
  assign unused_chk = ^{p3_turn_q, pipe_sf_read_p1, p2_turn};

endmodule
