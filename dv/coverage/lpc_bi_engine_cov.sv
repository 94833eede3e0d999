// BI engine cover points

module lpc_bi_engine_cov
  import lpc_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic [BiSlots-1:0] valid_q,
  input logic               pipe_bi_launch_valid_p3,
  input logic               pipe_bi_evict_valid_p3,
  input logic [        1:0] queue_push,
  input logic               pipe_bi_rsp_valid_p3,
  input logic               bi_pipe_rsp_expected_p3,
  input logic               pipe_bi_rsp_dirty_p3,
  input logic               pipe_bi_rsp_poison_p3
);

  logic answer;
  logic stray;

  assign answer = pipe_bi_rsp_valid_p3 && bi_pipe_rsp_expected_p3;
  assign stray  = pipe_bi_rsp_valid_p3 && !bi_pipe_rsp_expected_p3;

  // BIRSP kinds
  birsp_clean : cover property (@(posedge clk) answer && !pipe_bi_rsp_dirty_p3);
  birsp_dirty : cover property (@(posedge clk)
    answer && pipe_bi_rsp_dirty_p3 && !pipe_bi_rsp_poison_p3);
  birsp_poisoned : cover property (@(posedge clk)
    answer && pipe_bi_rsp_dirty_p3 && pipe_bi_rsp_poison_p3);
  birsp_unexpected : cover property (@(posedge clk) stray);

  // Slot launches and waits
  bi_launch : cover property (@(posedge clk) pipe_bi_launch_valid_p3);
  bi_evict_launch : cover property (@(posedge clk) pipe_bi_evict_valid_p3);
  bi_wait_slot : cover property (@(posedge clk) queue_push[0]);
  bi_wait_evict_entry : cover property (@(posedge clk) queue_push[1]);

  // Slots at full
  bi_request_slots_full : cover property (@(posedge clk)
    rst_n && (&valid_q[BiReqSlots-1:0]));
  bi_evict_entries_full : cover property (@(posedge clk)
    rst_n && (&valid_q[BiSlots-1:BiReqSlots]));

  // Reset with BIs outstanding
  reset_bi_outstanding : cover property (@(posedge clk)
    rst_n && (valid_q != '0) ##1 !rst_n);

endmodule
