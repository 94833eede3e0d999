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
  input logic p2_turn,
  input logic p3_birsp_q,
  input logic bi_pipe_rsp_expected_p3,
  input logic pipe_sf_turn_p3,
  input logic p3_bi_unexpected,
  input logic p3_bi_poison,
  input logic err_valid_q,
  input err_rec_t err_q
);

  // Skid register room
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(skid_valid_q && p2_disp_valid && p3_disp_valid))
  else $error("%m: dispatch skid overflow");

  // P0 held behind P1
  a_hold_blocks_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) p1_stall |-> !arb_pipe_valid_p0)
  else $error("%m: op entered while P1 was stalled");

  a_stall_keeps_op :
  assert property (@(posedge clk) disable iff (!rst_n) p1_stall |=> p1_valid_q)
  else $error("%m: stalled op left P1");

  // Stray BIRSP, one record
  a_stray_no_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    p3_birsp_q && !bi_pipe_rsp_expected_p3 |-> !pipe_sf_turn_p3)
  else $error("%m: stray BIRSP took a snoop-filter turn");

  a_stray_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    p3_bi_unexpected |=> err_valid_q && err_q.kind == ERR_BI_UNEXPECTED && err_q.addr == '0)
  else $error("%m: stray BIRSP without its record");

  // Poisoned dirty BIRSP record
  a_poison_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    p3_bi_poison |=> err_valid_q && err_q.kind == ERR_BI_POISON)
  else $error("%m: poisoned dirty BIRSP without its record");

  a_poison_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    p3_bi_poison |-> p3_birsp_q && bi_pipe_rsp_expected_p3 && !p3_bi_unexpected)
  else $error("%m: poison record for a BIRSP that was not taken");

  logic unused_chk;
  assign unused_chk = ^{p3_turn_q, pipe_sf_read_p1, p2_turn};

endmodule
