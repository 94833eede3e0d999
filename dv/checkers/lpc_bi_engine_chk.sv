// BI engine checker

module lpc_bi_engine_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS    = 4,
  parameter  int unsigned LINE_W       = 30,
  parameter  int unsigned ENTRY_W      = 6,
  parameter  int unsigned WAIT_ENTRIES = 60,
  localparam int unsigned SlotW        = $clog2(BiSlots)
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic       [  BiSlots-1:0]                valid_q,
  input logic       [  BiSlots-1:0]                active_q,
  input logic       [  BiSlots-1:0][NUM_HOSTS-1:0] pending_q,
  input logic       [  BiSlots-1:0][NUM_HOSTS-1:0] unsent_q,
  input logic                                      pipe_bi_launch_valid_p3,
  input bi_launch_t                                pipe_bi_launch_p3,
  input logic                                      pipe_bi_evict_valid_p3,
  input logic                                      bi_pipe_evict_ok_p3,
  input logic                                      home_xbar_bireq_valid,
  input bireq_msg_t                                home_xbar_bireq,
  input logic       [NUM_HOSTS-1:0]                xbar_home_bireq_ready,
  input logic       [          1:0]                queue_push,
  input logic       [          1:0]                queue_pop,
  input logic       [          1:0]                queue_full,
  input logic       [  ENTRY_W-1:0]                queue_head             [      2],
  input logic       [  ENTRY_W-1:0]                pipe_bi_entry_p3,
  input logic                                      trk_bi_evict_free_valid,
  input logic       [    SlotW-1:0]                trk_bi_evict_free_slot,
  input logic       [  BiSlots-1:0]                dirty_q,
  input logic       [  BiSlots-1:0]                poison_q,
  input logic       [   LINE_W-1:0]                line_q                 [BiSlots],
  input logic                                      pipe_bi_rsp_valid_p2,
  input logic       [   LINE_W-1:0]                pipe_bi_rsp_line_p2,
  input logic                                      bi_pipe_rsp_data_p2,
  input logic                                      pipe_bi_rsp_valid_p3,
  input logic       [    HostW-1:0]                pipe_bi_rsp_host_p3,
  input logic       [    SlotW-1:0]                rsp_slot,
  input logic                                      rsp_take,
  input logic                                      done_valid_q
);

  // BI slots and BIREQ room
  a_unsent_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (unsent_q & ~pending_q) == '0)
  else $error("%m: BIREQ waiting to be sent with no target pending");

  a_bireq_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_xbar_bireq_valid |-> xbar_home_bireq_ready[int'(home_xbar_bireq.host)])
  else $error("%m: BIREQ to host %0d without room", home_xbar_bireq.host);

  // Launch slot choice
  a_launch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_bi_launch_valid_p3 |->
      (pipe_bi_launch_p3.slot < SlotW'(BiReqSlots)) ? !valid_q[pipe_bi_launch_p3.slot] :
                                                      valid_q[pipe_bi_launch_p3.slot] &&
                                                      !active_q[pipe_bi_launch_p3.slot])
  else $error("%m: launch into slot %0d that is taken", pipe_bi_launch_p3.slot);

  a_launch_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_bi_launch_valid_p3 |-> pipe_bi_launch_p3.targets != '0)
  else $error("%m: launch with no target");

  a_evict_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_bi_evict_valid_p3 |-> bi_pipe_evict_ok_p3)
  else $error("%m: eviction reserved without a free eviction entry");

  // Running slot waits on a host
  a_active_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (active_q & ~valid_q) == '0)
  else $error("%m: running slot that is not taken");

  for (genvar s = 0; s < BiSlots; s++) begin : g_slot
    a_active_has_target :
    assert property (@(posedge clk) disable iff (!rst_n) active_q[s] |-> pending_q[s] != '0)
    else $error("%m: slot %0d running with nothing pending", s);
  end

  // Track wait queue entries
  logic [WAIT_ENTRIES-1:0] queued_q     [2];
  logic                    push_request;
  logic                    push_queued;

  assign push_request = (32'(pipe_bi_entry_p3) < WAIT_ENTRIES);
  assign push_queued  = push_request &&
                        (queued_q[0][pipe_bi_entry_p3] || queued_q[1][pipe_bi_entry_p3]);

  for (genvar q = 0; q < 2; q++) begin : g_queued
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q[q] <= '0;
      end else begin
        if (queue_pop[q] && 32'(queue_head[q]) < WAIT_ENTRIES) begin
          queued_q[q][queue_head[q]] <= 1'b0;
        end
        if (queue_push[q] && push_request) begin
          queued_q[q][pipe_bi_entry_p3] <= 1'b1;
        end
      end
    end
  end

  // A wait queue has room for every push, because only request entries wait
  // and none of them waits twice
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push & queue_full) == '0)
  else $error("%m: push into full wait queue %b", queue_push);

  a_queue_request_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push != '0) |-> push_request)
  else $error("%m: entry %0d queued, which is not a request entry", pipe_bi_entry_p3);

  a_queue_once :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push != '0) |-> !push_queued)
  else $error("%m: entry %0d queued while already waiting", pipe_bi_entry_p3);

  a_evict_free_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_bi_evict_free_valid |-> valid_q[trk_bi_evict_free_slot] &&
                                !active_q[trk_bi_evict_free_slot] &&
                                trk_bi_evict_free_slot >= SlotW'(BiReqSlots))
  else $error("%m: eviction slot %0d freed while not held", trk_bi_evict_free_slot);

  // A BIRSP is taken only by a running slot that waits on its host, for the
  // line the BIRSP looked up at P0
  a_rsp_take_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_take |-> active_q[rsp_slot] &&
                 ((pending_q[rsp_slot] & (NUM_HOSTS'(1) << pipe_bi_rsp_host_p3)) != '0) &&
                 (line_q[rsp_slot] == $past(
    pipe_bi_rsp_line_p2
  )))
  else
    $error(
      "%m: BIRSP of host %0d taken by slot %0d, which does not wait on it for its line",
      pipe_bi_rsp_host_p3,
      rsp_slot
    );

  a_rsp_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> $past(pipe_bi_rsp_valid_p2))
  else $error("%m: BIRSP taken at P3 that was not in P2");

  // Dirty data only when taken
  a_rsp_data_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    bi_pipe_rsp_data_p2 |-> pipe_bi_rsp_valid_p2 ##1 rsp_take)
  else $error("%m: dirty data kept for a BIRSP that P3 does not take");

  // Untaken BIRSP changes nothing
  a_rsp_drop_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_bi_rsp_valid_p3 && !rsp_take |=>
      $stable(
    active_q
  ) && $stable(
    pending_q
  ) && $stable(
    dirty_q
  ) && $stable(
    poison_q
  ) && !done_valid_q)
  else $error("%m: BIRSP dropped at P3 changed slot state");

endmodule
