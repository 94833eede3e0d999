// Gate-level reset check of the tracker

`timescale 1ps / 1ps

module tb_gls_tracker_reset
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 2,
  parameter int unsigned NUM_MEDIA       = 2,
  parameter int unsigned TRACKER_ENTRIES = 130,
  parameter int unsigned LINE_W          = 30,
  parameter bit          FEATURE_SF      = 1'b1,
  parameter int unsigned RESET_CYCLES    = 4,
  parameter int unsigned RUN_CYCLES      = 200
);

  localparam int unsigned ReqEntries = home_entries(TRACKER_ENTRIES, NUM_MEDIA);
  localparam int unsigned HomeEntries = ReqEntries + (FEATURE_SF ? EvictEntries : 0);
  localparam int unsigned EntryW = $clog2(HomeEntries);
  localparam int unsigned CountW = $clog2(HomeEntries + 1);
  localparam int unsigned SlotW = $clog2(BiSlots);
  localparam int unsigned Signals = 16;

  // Clock and reset
  logic clk;
  logic rst_in_n;
  wire  rst_sync_qn;
  wire  rst_sync_n;
  wire  rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1389 clk = ~clk;

  // Two-flop reset release
  DFFASRHQNx1_ASAP7_75t_R u_rst_sync0 (
    .QN    (rst_sync_qn),
    .D     (1'b1),
    .RESETN(rst_in_n),
    .SETN  (1'b1),
    .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_rst_sync1 (
    .QN    (rst_sync_n),
    .D     (~rst_sync_qn),
    .RESETN(rst_in_n),
    .SETN  (1'b1),
    .CLK   (clk)
  );
  assign rst_n = ~rst_sync_n;

  // Pipeline side
  logic     [            LINE_W-1:0] pipe_trk_line_p0;
  logic                              trk_pipe_hit_p1;
  logic     [            EntryW-1:0] trk_pipe_hit_entry_p1;
  logic     [            EntryW-1:0] trk_pipe_free_entry_p1;
  logic     [            CountW-1:0] trk_arb_free_count;
  logic                              pipe_trk_alloc_valid_p2;
  logic     [            EntryW-1:0] pipe_trk_alloc_entry_p2;
  home_op_t                          pipe_trk_op_p2;
  logic                              pipe_trk_background_p2;
  logic                              pipe_trk_denied_p2;
  logic                              pipe_trk_pred_valid_p2;
  logic     [            EntryW-1:0] pipe_trk_pred_entry_p2;
  logic                              pipe_trk_shared_p2;
  logic                              pipe_trk_evict_p2;
  logic                              trk_pipe_start_p2;

  // Replay issue
  logic                              pipe_trk_replay_valid_p2;
  logic     [            EntryW-1:0] pipe_trk_replay_entry_p2;
  logic                              trk_pipe_replay_sf_done_p2;
  logic                              trk_pipe_replay_write_p2;
  logic                              trk_pipe_replay_poison_p2;
  logic                              trk_pipe_replay_evict_p2;
  logic                              trk_pipe_replay_fresh_p2;
  logic     [     TrackerIndexW-1:0] trk_pipe_replay_wbuf_p2;

  // Snoop-filter outcome
  logic                              pipe_trk_sf_valid_p4;
  logic     [            EntryW-1:0] pipe_trk_sf_entry_p4;
  logic                              pipe_trk_sf_go_p4;
  logic                              pipe_trk_sf_bi_p4;
  logic                              pipe_trk_sf_park_p4;
  logic                              pipe_trk_sf_stale_p4;
  logic                              pipe_trk_sf_handover_p4;
  logic     [            EntryW-1:0] pipe_trk_hand_entry_p4;
  logic                              pipe_trk_evict_alloc_p4;
  logic     [            EntryW-1:0] pipe_trk_evict_entry_p4;
  logic     [            LINE_W-1:0] pipe_trk_evict_line_p4;

  // BI engine
  logic                              bi_trk_done_valid;
  logic     [            EntryW-1:0] bi_trk_done_entry;
  logic                              bi_trk_done_dirty;
  logic                              bi_trk_done_poison;
  logic                              bi_trk_done_evict;
  logic     [            EntryW-1:0] bi_trk_done_hand_entry;
  logic     [             SlotW-1:0] bi_trk_done_slot;
  logic                              bi_trk_wake_valid;
  logic     [            EntryW-1:0] bi_trk_wake_entry;
  logic                              trk_bi_evict_free_valid;
  logic     [             SlotW-1:0] trk_bi_evict_free_slot;
  logic                              trk_bi_data_free_valid;
  logic     [             SlotW-1:0] trk_bi_data_free_slot;

  // Replay source
  logic                              trk_arb_replay_valid;
  home_op_t                          trk_arb_replay;
  logic                              trk_arb_replay_background;
  logic                              arb_trk_replay_pop;

  // Media side completions and forwarding
  logic                              disp_trk_rd_done_valid;
  logic     [     TrackerIndexW-1:0] disp_trk_rd_done_entry;
  logic                              disp_trk_wr_done_valid;
  logic     [     TrackerIndexW-1:0] disp_trk_wr_done_entry;
  logic                              disp_trk_wr_done_error;
  logic                              buf_trk_fwd_done_valid;
  logic     [     TrackerIndexW-1:0] buf_trk_fwd_done_entry;
  logic     [         NUM_HOSTS-1:0] buf_trk_fwd_room;
  logic                              trk_fwd_valid;
  fwd_op_t                           trk_fwd;

  // Local responses
  logic                              pipe_rsp_ndr_valid;
  ndr_msg_t                          pipe_rsp_ndr;
  logic     [         NUM_HOSTS-1:0] rsp_pipe_ndr_ready;
  logic                              pipe_rsp_drs_valid;
  drs_msg_t                          pipe_rsp_drs;
  logic     [         NUM_HOSTS-1:0] rsp_pipe_drs_ready;
  logic                              home_san_done_valid;
  bg_done_t                          home_san_done;

  // Release snapshot
  logic     [       HomeEntries-1:0] trk_fw_busy;
  logic     [       HomeEntries-1:0] trk_fw_freed;
  logic     [HomeEntries*LINE_W-1:0] trk_fw_line;

  // Netlist under test
  lpc_tracker u_dut (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .pipe_trk_line_p0          (pipe_trk_line_p0),
    .trk_pipe_hit_p1           (trk_pipe_hit_p1),
    .trk_pipe_hit_entry_p1     (trk_pipe_hit_entry_p1),
    .trk_pipe_free_entry_p1    (trk_pipe_free_entry_p1),
    .trk_arb_free_count        (trk_arb_free_count),
    .pipe_trk_alloc_valid_p2   (pipe_trk_alloc_valid_p2),
    .pipe_trk_alloc_entry_p2   (pipe_trk_alloc_entry_p2),
    .pipe_trk_op_p2            (pipe_trk_op_p2),
    .pipe_trk_background_p2    (pipe_trk_background_p2),
    .pipe_trk_denied_p2        (pipe_trk_denied_p2),
    .pipe_trk_pred_valid_p2    (pipe_trk_pred_valid_p2),
    .pipe_trk_pred_entry_p2    (pipe_trk_pred_entry_p2),
    .pipe_trk_shared_p2        (pipe_trk_shared_p2),
    .pipe_trk_evict_p2         (pipe_trk_evict_p2),
    .trk_pipe_start_p2         (trk_pipe_start_p2),
    .pipe_trk_replay_valid_p2  (pipe_trk_replay_valid_p2),
    .pipe_trk_replay_entry_p2  (pipe_trk_replay_entry_p2),
    .trk_pipe_replay_sf_done_p2(trk_pipe_replay_sf_done_p2),
    .trk_pipe_replay_write_p2  (trk_pipe_replay_write_p2),
    .trk_pipe_replay_poison_p2 (trk_pipe_replay_poison_p2),
    .trk_pipe_replay_evict_p2  (trk_pipe_replay_evict_p2),
    .trk_pipe_replay_fresh_p2  (trk_pipe_replay_fresh_p2),
    .trk_pipe_replay_wbuf_p2   (trk_pipe_replay_wbuf_p2),
    .pipe_trk_sf_valid_p4      (pipe_trk_sf_valid_p4),
    .pipe_trk_sf_entry_p4      (pipe_trk_sf_entry_p4),
    .pipe_trk_sf_go_p4         (pipe_trk_sf_go_p4),
    .pipe_trk_sf_bi_p4         (pipe_trk_sf_bi_p4),
    .pipe_trk_sf_park_p4       (pipe_trk_sf_park_p4),
    .pipe_trk_sf_stale_p4      (pipe_trk_sf_stale_p4),
    .pipe_trk_sf_handover_p4   (pipe_trk_sf_handover_p4),
    .pipe_trk_hand_entry_p4    (pipe_trk_hand_entry_p4),
    .pipe_trk_evict_alloc_p4   (pipe_trk_evict_alloc_p4),
    .pipe_trk_evict_entry_p4   (pipe_trk_evict_entry_p4),
    .pipe_trk_evict_line_p4    (pipe_trk_evict_line_p4),
    .bi_trk_done_valid         (bi_trk_done_valid),
    .bi_trk_done_entry         (bi_trk_done_entry),
    .bi_trk_done_dirty         (bi_trk_done_dirty),
    .bi_trk_done_poison        (bi_trk_done_poison),
    .bi_trk_done_evict         (bi_trk_done_evict),
    .bi_trk_done_hand_entry    (bi_trk_done_hand_entry),
    .bi_trk_done_slot          (bi_trk_done_slot),
    .bi_trk_wake_valid         (bi_trk_wake_valid),
    .bi_trk_wake_entry         (bi_trk_wake_entry),
    .trk_bi_evict_free_valid   (trk_bi_evict_free_valid),
    .trk_bi_evict_free_slot    (trk_bi_evict_free_slot),
    .trk_bi_data_free_valid    (trk_bi_data_free_valid),
    .trk_bi_data_free_slot     (trk_bi_data_free_slot),
    .trk_arb_replay_valid      (trk_arb_replay_valid),
    .trk_arb_replay            (trk_arb_replay),
    .trk_arb_replay_background (trk_arb_replay_background),
    .arb_trk_replay_pop        (arb_trk_replay_pop),
    .disp_trk_rd_done_valid    (disp_trk_rd_done_valid),
    .disp_trk_rd_done_entry    (disp_trk_rd_done_entry),
    .disp_trk_wr_done_valid    (disp_trk_wr_done_valid),
    .disp_trk_wr_done_entry    (disp_trk_wr_done_entry),
    .disp_trk_wr_done_error    (disp_trk_wr_done_error),
    .buf_trk_fwd_done_valid    (buf_trk_fwd_done_valid),
    .buf_trk_fwd_done_entry    (buf_trk_fwd_done_entry),
    .buf_trk_fwd_room          (buf_trk_fwd_room),
    .trk_fwd_valid             (trk_fwd_valid),
    .trk_fwd                   (trk_fwd),
    .pipe_rsp_ndr_valid        (pipe_rsp_ndr_valid),
    .pipe_rsp_ndr              (pipe_rsp_ndr),
    .rsp_pipe_ndr_ready        (rsp_pipe_ndr_ready),
    .pipe_rsp_drs_valid        (pipe_rsp_drs_valid),
    .pipe_rsp_drs              (pipe_rsp_drs),
    .rsp_pipe_drs_ready        (rsp_pipe_drs_ready),
    .home_san_done_valid       (home_san_done_valid),
    .home_san_done             (home_san_done),
    .trk_fw_busy               (trk_fw_busy),
    .trk_fw_freed              (trk_fw_freed),
    .trk_fw_line               (trk_fw_line)
  );

  // X and Z tally
  int unsigned bad_bits;
  bit          reported [Signals];

  // Print new unknown bits
  task automatic check_output(input int unsigned id, input string name,
                              input logic [HomeEntries-1:0] value, input int unsigned width);
    for (int unsigned i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        bad_bits++;
        if (!reported[id]) $display("[%0d] X/Z on %s[%0d] (%b)", cycle, name, i, value[i]);
      end
    end
    for (int unsigned i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) reported[id] = 1'b1;
    end
  endtask

  // Check every control output
  task automatic check_outputs();
    check_output(0, "trk_fw_busy", trk_fw_busy, HomeEntries);
    check_output(1, "trk_fw_freed", trk_fw_freed, HomeEntries);
    check_output(2, "trk_pipe_hit_p1", HomeEntries'(trk_pipe_hit_p1), 1);
    check_output(3, "trk_arb_free_count", HomeEntries'(trk_arb_free_count), CountW);
    check_output(4, "trk_pipe_start_p2", HomeEntries'(trk_pipe_start_p2), 1);
    check_output(5, "trk_bi_evict_free_valid", HomeEntries'(trk_bi_evict_free_valid), 1);
    check_output(6, "trk_bi_data_free_valid", HomeEntries'(trk_bi_data_free_valid), 1);
    check_output(7, "trk_arb_replay_valid", HomeEntries'(trk_arb_replay_valid), 1);
    check_output(8, "trk_fwd_valid", HomeEntries'(trk_fwd_valid), 1);
    check_output(9, "pipe_rsp_ndr_valid", HomeEntries'(pipe_rsp_ndr_valid), 1);
    check_output(10, "pipe_rsp_drs_valid", HomeEntries'(pipe_rsp_drs_valid), 1);
    check_output(11, "home_san_done_valid", HomeEntries'(home_san_done_valid), 1);
  endtask

  // Count the cycles
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    bad_bits = 0;
    for (int i = 0; i < Signals; i++) reported[i] = 1'b0;
    if ($test$plusargs("vcd")) begin
      $dumpfile("tb_gls_tracker_reset.vcd");
      $dumpvars(0, u_dut);
    end

    // Idle inputs in reset
    rst_in_n = 1'b0;
    pipe_trk_line_p0 = '0;
    pipe_trk_alloc_valid_p2 = 1'b0;
    pipe_trk_alloc_entry_p2 = '0;
    pipe_trk_op_p2 = '0;
    pipe_trk_background_p2 = 1'b0;
    pipe_trk_denied_p2 = 1'b0;
    pipe_trk_pred_valid_p2 = 1'b0;
    pipe_trk_pred_entry_p2 = '0;
    pipe_trk_shared_p2 = 1'b0;
    pipe_trk_evict_p2 = 1'b0;
    pipe_trk_replay_valid_p2 = 1'b0;
    pipe_trk_replay_entry_p2 = '0;
    pipe_trk_sf_valid_p4 = 1'b0;
    pipe_trk_sf_entry_p4 = '0;
    pipe_trk_sf_go_p4 = 1'b0;
    pipe_trk_sf_bi_p4 = 1'b0;
    pipe_trk_sf_park_p4 = 1'b0;
    pipe_trk_sf_stale_p4 = 1'b0;
    pipe_trk_sf_handover_p4 = 1'b0;
    pipe_trk_hand_entry_p4 = '0;
    pipe_trk_evict_alloc_p4 = 1'b0;
    pipe_trk_evict_entry_p4 = '0;
    pipe_trk_evict_line_p4 = '0;
    bi_trk_done_valid = 1'b0;
    bi_trk_done_entry = '0;
    bi_trk_done_dirty = 1'b0;
    bi_trk_done_poison = 1'b0;
    bi_trk_done_evict = 1'b0;
    bi_trk_done_hand_entry = '0;
    bi_trk_done_slot = '0;
    bi_trk_wake_valid = 1'b0;
    bi_trk_wake_entry = '0;
    arb_trk_replay_pop = 1'b0;
    disp_trk_rd_done_valid = 1'b0;
    disp_trk_rd_done_entry = '0;
    disp_trk_wr_done_valid = 1'b0;
    disp_trk_wr_done_entry = '0;
    disp_trk_wr_done_error = 1'b0;
    buf_trk_fwd_done_valid = 1'b0;
    buf_trk_fwd_done_entry = '0;
    buf_trk_fwd_room = '0;
    rsp_pipe_ndr_ready = '0;
    rsp_pipe_drs_ready = '0;

    // Leave every payload and entry input at X, as unreset datapath flops drive it
    // The predecessor valid is among them, because the allocation valid qualifies it.
    if ($test$plusargs("x_data")) begin
      pipe_trk_line_p0 = 'x;
      pipe_trk_alloc_entry_p2 = 'x;
      pipe_trk_op_p2 = 'x;
      pipe_trk_background_p2 = 1'bx;
      pipe_trk_denied_p2 = 1'bx;
      pipe_trk_pred_valid_p2 = 1'bx;
      pipe_trk_pred_entry_p2 = 'x;
      pipe_trk_shared_p2 = 1'bx;
      pipe_trk_evict_p2 = 1'bx;
      pipe_trk_replay_entry_p2 = 'x;
      pipe_trk_sf_entry_p4 = 'x;
      pipe_trk_sf_go_p4 = 1'bx;
      pipe_trk_sf_bi_p4 = 1'bx;
      pipe_trk_sf_park_p4 = 1'bx;
      pipe_trk_sf_stale_p4 = 1'bx;
      pipe_trk_sf_handover_p4 = 1'bx;
      pipe_trk_hand_entry_p4 = 'x;
      pipe_trk_evict_entry_p4 = 'x;
      pipe_trk_evict_line_p4 = 'x;
      bi_trk_done_entry = 'x;
      bi_trk_done_dirty = 1'bx;
      bi_trk_done_poison = 1'bx;
      bi_trk_done_evict = 1'bx;
      bi_trk_done_hand_entry = 'x;
      bi_trk_done_slot = 'x;
      bi_trk_wake_entry = 'x;
      disp_trk_rd_done_entry = 'x;
      disp_trk_wr_done_entry = 'x;
      disp_trk_wr_done_error = 1'bx;
      buf_trk_fwd_done_entry = 'x;
      $display("[%0d] payload and entry inputs held at X", cycle);
    end
    $display("[%0d] reset asserted, every register starts at X", cycle);

    // Release reset between clock edges
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_in_n = 1'b1;
    $display("[%0d] reset released, checking the control outputs for %0d cycles", cycle,
             RUN_CYCLES);

    // Sample after each edge
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_outputs();
      if (cycle % 50 == 0) $display("[%0d] %0d unknown output bits so far", cycle, bad_bits);
    end

    // Report
    if (bad_bits != 0) begin
      $display("GLS RESET FAILED: %0d unknown output bits", bad_bits);
      $fatal(1);
    end
    $display("GLS RESET PASSED after %0d cycles", cycle);
    $finish;
  end

endmodule
