// Home pipeline checker

module lpc_home_pipe_chk
  import lpc_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic stall_p1,
  input logic valid_p1_q,
  input logic arb_pipe_valid_p0,
  input logic disp_valid_p2,
  input logic disp_valid_p3,
  input logic skid_valid_q,
  input logic turn_p3_q,
  input logic pipe_sf_read_p1,
  input logic turn_p2,
  input logic birsp_p3_q,
  input logic bi_pipe_rsp_expected_p3,
  input logic pipe_sf_turn_p3,
  input logic bi_unexpected_p3,
  input logic bi_poison_p3,
  input logic err_valid_q,
  input err_rec_t err_q
);

  // Skid register room
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(skid_valid_q && disp_valid_p2 && disp_valid_p3))
  else $error("%m: dispatch skid overflow");

  // P0 held behind P1
  a_hold_blocks_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) stall_p1 |-> !arb_pipe_valid_p0)
  else $error("%m: op entered while P1 was stalled");

  a_stall_keeps_op :
  assert property (@(posedge clk) disable iff (!rst_n) stall_p1 |=> valid_p1_q)
  else $error("%m: stalled op left P1");

  // Stray BIRSP, one record
  a_stray_no_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    birsp_p3_q && !bi_pipe_rsp_expected_p3 |-> !pipe_sf_turn_p3)
  else $error("%m: stray BIRSP took a snoop-filter turn");

  a_stray_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    bi_unexpected_p3 |=> err_valid_q && err_q.kind == ERR_BI_UNEXPECTED && err_q.addr == '0)
  else $error("%m: stray BIRSP without its record");

  // Poisoned dirty BIRSP record
  a_poison_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    bi_poison_p3 |=> err_valid_q && err_q.kind == ERR_BI_POISON)
  else $error("%m: poisoned dirty BIRSP without its record");

  a_poison_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    bi_poison_p3 |-> birsp_p3_q && bi_pipe_rsp_expected_p3 && !bi_unexpected_p3)
  else $error("%m: poison record for a BIRSP that was not taken");

  logic unused_chk;
  assign unused_chk = ^{turn_p3_q, pipe_sf_read_p1, turn_p2};

endmodule
