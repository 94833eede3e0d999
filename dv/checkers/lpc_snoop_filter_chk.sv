// Snoop filter checker

module lpc_snoop_filter_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS = 4,
  parameter  int unsigned SET_W     = 9,
  parameter  int unsigned LINE_W    = 30
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   init_q,
  input logic                   pipe_sf_read_p1,
  input logic      [LINE_W-1:0] pipe_sf_line_p1,
  input logic                   sf_pipe_stall_p1,
  input logic                   read_go,
  input logic                   valid_p2_q,
  input logic                   valid_p3_q,
  input logic      [LINE_W-1:0] line_p3_q,
  input logic                   write_p4_q,
  input logic      [ SET_W-1:0] index_p4_q,
  input logic      [SfWays-1:0] hit_p3_q,
  input logic                   pipe_sf_turn_p3,
  input sf_op_t                 pipe_sf_op_p3,
  input sf_result_t             sf_pipe_result_p3
);

  // No read of a set in flight
  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_go && write_p4_q |-> index_p4_q != pipe_sf_line_p1[SET_W-1:0])
  else $error("%m: set %0h read in the cycle of its write", index_p4_q);

  a_init_stalls :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_q && pipe_sf_read_p1 |-> sf_pipe_stall_p1)
  else $error("%m: set read during the reset walk");

  // P3 turn follows its read
  a_turn_has_set :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_sf_turn_p3 |-> valid_p3_q)
  else $error("%m: turn at P3 without a set read");

  a_read_advances :
  assert property (@(posedge clk) disable iff (!rst_n) read_go |=> valid_p2_q ##1 valid_p3_q)
  else $error("%m: set read did not reach P3");

  // One way per line
  a_one_way_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) valid_p3_q |-> $onehot0(hit_p3_q))
  else $error("%m: line %0h held by ways %b", line_p3_q, hit_p3_q);

  // A result never both launches BIs and parks
  a_result_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_sf_turn_p3 |-> $onehot0({sf_pipe_result_p3.bi, sf_pipe_result_p3.park,
                                  sf_pipe_result_p3.slot_wait, sf_pipe_result_p3.handover}))
  else $error("%m: conflicting snoop-filter result");

  a_bi_has_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_sf_turn_p3 && sf_pipe_result_p3.bi |-> sf_pipe_result_p3.targets != '0)
  else $error("%m: BI launch without targets");

  // A writer never invalidates itself
  a_no_self_bi :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_sf_turn_p3 && sf_pipe_result_p3.bi &&
    pipe_sf_op_p3.kind inside {SF_RD_NC, SF_RD_S, SF_RD_E, SF_WR} |->
      !sf_pipe_result_p3.targets[pipe_sf_op_p3.host])
  else $error("%m: BI to the requesting host %0d", pipe_sf_op_p3.host);

  // Eviction victim tracked
  a_evict_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_sf_turn_p3 && pipe_sf_op_p3.kind == SF_EVICT |-> sf_pipe_result_p3.tracked)
  else $error("%m: eviction of line %0h found no way", line_p3_q);

  logic unused_chk;
  assign unused_chk = ^{NUM_HOSTS, pipe_sf_op_p3.owner_host};

endmodule
