// Snoop-filter cover points

module lpc_snoop_filter_cov
  import lpc_pkg::*;
(
  input logic       clk,
  input logic       rst_n,
  input logic       init_q,
  input logic       sf_pipe_stall_p1,
  input logic       decide,
  input sf_kind_e   kind,
  input logic       hit_any,
  input logic       free_any,
  input logic       slots_in_set,
  input logic       evict,
  input logic       park,
  input logic       handover,
  input logic       bi,
  input logic       slot_wait,
  input logic       owner
);

  logic request;
  logic allocate_try;

  assign request      = decide && (kind != SF_BIRSP) && (kind != SF_EVICT);
  assign allocate_try = decide && !hit_any && (kind == SF_RD_S || kind == SF_RD_E);

  // Decisions at P3
  sf_hit : cover property (@(posedge clk) request && hit_any);
  sf_allocate : cover property (@(posedge clk) allocate_try && free_any);
  sf_evict : cover property (@(posedge clk) decide && evict);
  sf_wait_way : cover property (@(posedge clk) allocate_try && park && !evict);
  sf_handover : cover property (@(posedge clk) decide && handover);
  sf_bi_launch : cover property (@(posedge clk) request && bi);
  sf_bi_evict : cover property (@(posedge clk) decide && (kind == SF_EVICT) && bi);
  sf_bi_sanitize : cover property (@(posedge clk) decide && (kind == SF_ZERO) && bi);
  sf_slot_wait : cover property (@(posedge clk) decide && slot_wait);
  sf_writeback_owner : cover property (@(posedge clk) decide && (kind == SF_WB) && owner);
  sf_writeback_stale : cover property (@(posedge clk) decide && (kind == SF_WB) && !owner);
  sf_birsp_last : cover property (@(posedge clk) decide && (kind == SF_BIRSP));

  // Every BI slot on one set
  corner_evict_all_busy : cover property (@(posedge clk)
    allocate_try && !free_any && slots_in_set);

  // Set conflict at P1
  sf_set_stall : cover property (@(posedge clk) rst_n && !init_q && sf_pipe_stall_p1);

endmodule
