// Tracker testbench

module tb_tracker
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 3,
  parameter int unsigned NUM_MEDIA       = 8,
  parameter int unsigned TRACKER_ENTRIES = 64,
  parameter int unsigned MEDIA_EXTENTS   = 16,
  parameter int unsigned EXTENT_SHIFT    = 14,
  parameter bit          FEATURE_DC      = 1'b1,
  parameter bit          FEATURE_SF      = 1'b0,
  parameter int unsigned RANDOM_OPS      = 6000,
  parameter bit          FILL_ONLY       = 1'b0
);

  // Request and eviction entries
  localparam int unsigned HomeEntries = home_entries(TRACKER_ENTRIES, NUM_MEDIA);
  localparam int unsigned TrackerEntries = HomeEntries + (FEATURE_SF ? EvictEntries : 0);
  localparam int unsigned EntryW = $clog2(TrackerEntries);
  localparam int unsigned CountW = $clog2(TrackerEntries + 1);
  localparam int unsigned LineW = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS) - LineOffsetW;
  localparam int unsigned ExtentLines = 1 << (EXTENT_SHIFT - LineOffsetW);
  localparam int unsigned MaxTxns = 32768;
  localparam int unsigned HotLines = 5;
  localparam int unsigned HostDepth = 2;
  localparam int unsigned HostLimit = 12;
  localparam longint Hold = 64'h7fff_ffff_ffff;
  localparam longint WatchdogCycles = 400000;

  // Clock, reset and watchdog
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The fill of every entry has a deadline of its own, because the general
  // watchdog takes hours of simulation in a 2,048-entry home
  longint fill_deadline;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
    if (fill_deadline > 0 && cycle >= fill_deadline) begin
      $display("ERROR: cycle %0d: reads of the fill not all at media by the deadline", cycle);
      $display("TEST FAILED");
      $fatal(1, "fill deadline");
    end
  end

  // Inputs of the pipeline side
  logic       [    NUM_HOSTS-1:0] xbar_home_req_valid;
  dec_req_t   [    NUM_HOSTS-1:0] xbar_home_req;
  logic       [    NUM_HOSTS-1:0] home_xbar_req_pop;
  logic       [    NUM_HOSTS-1:0] xbar_home_birsp_valid;
  birsp_msg_t [    NUM_HOSTS-1:0] xbar_home_birsp;
  logic       [    NUM_HOSTS-1:0] home_xbar_birsp_pop;
  logic                           cap_home_cfg_valid;
  cfg_op_t                        cap_home_cfg;
  logic                           home_cap_cfg_ready;
  logic                           home_cap_drain_valid;
  logic       [ ExtentIndexW-1:0] home_cap_drain_extent;
  logic                           san_home_bg_valid;
  bg_op_t                         san_home_bg;
  logic                           home_san_bg_ready;
  logic                           home_san_done_valid;
  bg_done_t                       home_san_done;
  logic                           pipe_ras_err_valid;
  err_rec_t                       pipe_ras_err;

  // Media side
  logic                           pipe_disp_valid;
  disp_op_t                       pipe_disp;
  logic                           pipe_wbuf_valid;
  logic       [TrackerIndexW-1:0] pipe_wbuf_entry;
  logic       [        DataW-1:0] pipe_wbuf_data;
  logic       [        MaskW-1:0] pipe_wbuf_mask;
  logic                           trk_fwd_valid;
  fwd_op_t                        trk_fwd;
  logic       [    NUM_HOSTS-1:0] buf_trk_fwd_room;
  logic                           buf_trk_fwd_done_valid;
  logic       [TrackerIndexW-1:0] buf_trk_fwd_done_entry;
  logic                           disp_trk_rd_done_valid;
  logic       [TrackerIndexW-1:0] disp_trk_rd_done_entry;
  logic                           disp_trk_wr_done_valid;
  logic       [TrackerIndexW-1:0] disp_trk_wr_done_entry;
  logic                           disp_trk_wr_done_error;
  logic                           pipe_rsp_ndr_valid;
  ndr_msg_t                       pipe_rsp_ndr;
  logic       [    NUM_HOSTS-1:0] rsp_pipe_ndr_ready;
  logic                           pipe_rsp_drs_valid;
  drs_msg_t                       pipe_rsp_drs;
  logic       [    NUM_HOSTS-1:0] rsp_pipe_drs_ready;

  // Internal nets
  logic                           arb_pipe_valid_p0;
  home_op_t                       arb_pipe_op_p0;
  logic                           arb_pipe_background_p0;
  logic                           arb_pipe_new_p0;
  logic       [        DataW-1:0] arb_pipe_data_p0;
  logic       [        MaskW-1:0] arb_pipe_mask_p0;
  logic                           pipe_arb_busy;
  logic       [              2:0] pipe_arb_claims;
  logic                           arb_fw_cfg_valid;
  cfg_op_t                        arb_fw_cfg;
  logic                           fw_arb_cfg_ready;
  logic       [        LineW-1:0] pipe_fw_line_p0;
  logic       [    NUM_HOSTS-1:0] fw_pipe_mask_p1;
  logic                           fw_pipe_shared_p1;
  logic       [        LineW-1:0] pipe_trk_line_p0;
  logic                           trk_pipe_hit_p1;
  logic       [       EntryW-1:0] trk_pipe_hit_entry_p1;
  logic       [       EntryW-1:0] trk_pipe_free_entry_p1;
  logic       [       CountW-1:0] trk_arb_free_count;
  logic                           pipe_trk_alloc_valid_p2;
  logic       [       EntryW-1:0] pipe_trk_alloc_entry_p2;
  home_op_t                       pipe_trk_op_p2;
  logic                           pipe_trk_background_p2;
  logic                           pipe_trk_denied_p2;
  logic                           pipe_trk_pred_valid_p2;
  logic       [       EntryW-1:0] pipe_trk_pred_entry_p2;
  logic                           trk_pipe_start_p2;
  logic                           pipe_trk_replay_valid_p1;
  logic       [       EntryW-1:0] pipe_trk_replay_entry_p1;
  logic                           pipe_trk_replay_valid_p2;
  logic       [       EntryW-1:0] pipe_trk_replay_entry_p2;
  logic                           trk_arb_replay_valid;
  home_op_t                       trk_arb_replay;
  logic                           trk_arb_replay_background;
  logic                           arb_trk_replay_pop;
  logic       [TrackerEntries-1:0] trk_fw_busy;
  logic       [TrackerEntries-1:0] trk_fw_freed;
  logic       [TrackerEntries-1:0][LineW-1:0] trk_fw_line;

  // Idle snoop-filter ports
  logic                   pipe_arb_hold;
  bi_id_t                 arb_bi_rsp_id_p0;
  logic                   pipe_trk_shared_p2;
  logic                   pipe_trk_evict_p2;
  logic                   trk_pipe_replay_sf_done_p2;
  logic                   trk_pipe_replay_write_p2;
  logic                   trk_pipe_replay_poison_p2;
  logic                   trk_pipe_replay_evict_p2;
  logic                   trk_pipe_replay_fresh_p2;
  logic                   pipe_trk_sf_valid_p4;
  logic [   EntryW-1:0]   pipe_trk_sf_entry_p4;
  logic                   pipe_trk_sf_go_p4;
  logic                   pipe_trk_sf_bi_p4;
  logic                   pipe_trk_sf_park_p4;
  logic                   pipe_trk_sf_stale_p4;
  logic                   pipe_trk_sf_handover_p4;
  logic [   EntryW-1:0]   pipe_trk_hand_entry_p4;
  logic                   pipe_trk_evict_alloc_p4;
  logic [   EntryW-1:0]   pipe_trk_evict_entry_p4;
  logic [    LineW-1:0]   pipe_trk_evict_line_p4;
  logic                   pipe_sf_read_p1;
  logic [    LineW-1:0]   pipe_sf_line_p1;
  logic                   pipe_sf_turn_p3;
  sf_op_t                 pipe_sf_op_p3;
  logic [   EntryW-1:0]   pipe_bi_entry_p3;
  logic                   pipe_bi_turn_p3;
  logic [$clog2(BiSlots)-1:0] pipe_bi_slot_p3;
  logic                   pipe_bi_evict_valid_p3;
  logic [    LineW-1:0]   pipe_bi_evict_line_p3;
  logic [    LineW-1:0]   pipe_bi_evict_hand_line_p3;
  logic [   EntryW-1:0]   pipe_bi_evict_hand_entry_p3;
  logic                   pipe_bi_launch_valid_p3;
  bi_launch_t             pipe_bi_launch_p3;
  logic                   pipe_bi_wait_valid_p3;
  logic                   pipe_bi_wait_way_p3;
  logic                   pipe_bi_rsp_valid_p2;
  bi_id_t                 pipe_bi_rsp_id_p2;
  logic [    HostW-1:0]   pipe_bi_rsp_host_p2;
  logic [     LineW-1:0]  pipe_bi_rsp_line_p2;
  logic                   pipe_bi_rsp_valid_p3;
  bi_id_t                 pipe_bi_rsp_id_p3;
  logic [    HostW-1:0]   pipe_bi_rsp_host_p3;
  logic                   pipe_bi_rsp_dirty_p3;
  logic                   pipe_bi_rsp_poison_p3;
  logic                   trk_bi_evict_free_valid;
  logic                   trk_bi_data_free_valid;
  logic [$clog2(BiSlots)-1:0] trk_bi_data_free_slot;
  logic [TrackerIndexW-1:0] trk_pipe_replay_wbuf_p2;
  logic [$clog2(BiSlots)-1:0] trk_bi_evict_free_slot;

  lpc_home_arb #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .FEATURE_SF     (FEATURE_SF)
  ) u_arb (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .xbar_home_req_valid      (xbar_home_req_valid),
    .xbar_home_req            (xbar_home_req),
    .home_xbar_req_pop        (home_xbar_req_pop),
    .quota_arb_full           ('0),
    .rquota_arb_full          ('0),
    .quota_arb_bg_full        (1'b0),
    .xbar_home_birsp_valid    (xbar_home_birsp_valid),
    .xbar_home_birsp          (xbar_home_birsp),
    .home_xbar_birsp_pop      (home_xbar_birsp_pop),
    .arb_bi_rsp_id_p0         (arb_bi_rsp_id_p0),
    .bi_arb_rsp_line_p0       ('0),
    .cap_home_cfg_valid       (cap_home_cfg_valid),
    .cap_home_cfg             (cap_home_cfg),
    .home_cap_cfg_ready       (home_cap_cfg_ready),
    .fw_arb_cfg_ready         (fw_arb_cfg_ready),
    .arb_fw_cfg_valid         (arb_fw_cfg_valid),
    .arb_fw_cfg               (arb_fw_cfg),
    .san_home_bg_valid        (san_home_bg_valid),
    .san_home_bg              (san_home_bg),
    .home_san_bg_ready        (home_san_bg_ready),
    .trk_arb_replay_valid     (trk_arb_replay_valid),
    .trk_arb_replay           (trk_arb_replay),
    .trk_arb_replay_background(trk_arb_replay_background),
    .arb_trk_replay_pop       (arb_trk_replay_pop),
    .pipe_arb_busy            (pipe_arb_busy),
    .pipe_arb_hold            (pipe_arb_hold),
    .pipe_arb_claims          (pipe_arb_claims),
    .trk_arb_free_count       (trk_arb_free_count),
    .arb_pipe_valid_p0        (arb_pipe_valid_p0),
    .arb_pipe_op_p0           (arb_pipe_op_p0),
    .arb_pipe_background_p0   (arb_pipe_background_p0),
    .arb_pipe_new_p0          (arb_pipe_new_p0),
    .arb_pipe_data_p0         (arb_pipe_data_p0),
    .arb_pipe_mask_p0         (arb_pipe_mask_p0)
  );

  lpc_home_pipe #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .LINE_W         (LineW),
    .FEATURE_DC     (FEATURE_DC),
    .FEATURE_SF     (FEATURE_SF)
  ) u_pipe (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .top_home_index          (MediaW'(1)),
    .arb_pipe_valid_p0       (arb_pipe_valid_p0),
    .arb_pipe_op_p0          (arb_pipe_op_p0),
    .arb_pipe_background_p0  (arb_pipe_background_p0),
    .arb_pipe_new_p0         (arb_pipe_new_p0),
    .arb_pipe_data_p0        (arb_pipe_data_p0),
    .arb_pipe_mask_p0        (arb_pipe_mask_p0),
    .pipe_arb_busy           (pipe_arb_busy),
    .pipe_arb_hold           (pipe_arb_hold),
    .pipe_arb_claims         (pipe_arb_claims),
    .pipe_fw_line_p0         (pipe_fw_line_p0),
    .fw_pipe_mask_p1         (fw_pipe_mask_p1),
    .fw_pipe_shared_p1       (fw_pipe_shared_p1),
    .pipe_trk_line_p0        (pipe_trk_line_p0),
    .trk_pipe_hit_p1         (trk_pipe_hit_p1),
    .trk_pipe_hit_entry_p1   (trk_pipe_hit_entry_p1),
    .trk_pipe_free_entry_p1  (trk_pipe_free_entry_p1),
    .pipe_trk_alloc_valid_p2 (pipe_trk_alloc_valid_p2),
    .pipe_trk_alloc_entry_p2 (pipe_trk_alloc_entry_p2),
    .pipe_trk_op_p2          (pipe_trk_op_p2),
    .pipe_trk_background_p2  (pipe_trk_background_p2),
    .pipe_trk_denied_p2      (pipe_trk_denied_p2),
    .pipe_trk_pred_valid_p2  (pipe_trk_pred_valid_p2),
    .pipe_trk_pred_entry_p2  (pipe_trk_pred_entry_p2),
    .pipe_trk_shared_p2      (pipe_trk_shared_p2),
    .pipe_trk_evict_p2       (pipe_trk_evict_p2),
    .trk_pipe_start_p2       (trk_pipe_start_p2),
    .pipe_trk_replay_valid_p1(pipe_trk_replay_valid_p1),
    .pipe_trk_replay_entry_p1(pipe_trk_replay_entry_p1),
    .pipe_trk_replay_valid_p2(pipe_trk_replay_valid_p2),
    .pipe_trk_replay_entry_p2(pipe_trk_replay_entry_p2),
    .trk_pipe_replay_sf_done_p2(trk_pipe_replay_sf_done_p2),
    .trk_pipe_replay_write_p2(trk_pipe_replay_write_p2),
    .trk_pipe_replay_poison_p2(trk_pipe_replay_poison_p2),
    .trk_pipe_replay_evict_p2(trk_pipe_replay_evict_p2),
    .trk_pipe_replay_fresh_p2(trk_pipe_replay_fresh_p2),
    .trk_pipe_replay_wbuf_p2 (trk_pipe_replay_wbuf_p2),
    .pipe_trk_sf_valid_p4    (pipe_trk_sf_valid_p4),
    .pipe_trk_sf_entry_p4    (pipe_trk_sf_entry_p4),
    .pipe_trk_sf_go_p4       (pipe_trk_sf_go_p4),
    .pipe_trk_sf_bi_p4       (pipe_trk_sf_bi_p4),
    .pipe_trk_sf_park_p4     (pipe_trk_sf_park_p4),
    .pipe_trk_sf_stale_p4    (pipe_trk_sf_stale_p4),
    .pipe_trk_sf_handover_p4 (pipe_trk_sf_handover_p4),
    .pipe_trk_hand_entry_p4  (pipe_trk_hand_entry_p4),
    .pipe_trk_evict_alloc_p4 (pipe_trk_evict_alloc_p4),
    .pipe_trk_evict_entry_p4 (pipe_trk_evict_entry_p4),
    .pipe_trk_evict_line_p4  (pipe_trk_evict_line_p4),
    .pipe_sf_read_p1         (pipe_sf_read_p1),
    .pipe_sf_line_p1         (pipe_sf_line_p1),
    .sf_pipe_stall_p1        (1'b0),
    .pipe_sf_turn_p3         (pipe_sf_turn_p3),
    .pipe_sf_op_p3           (pipe_sf_op_p3),
    .sf_pipe_result_p3       ('0),
    .pipe_bi_entry_p3        (pipe_bi_entry_p3),
    .pipe_bi_turn_p3         (pipe_bi_turn_p3),
    .bi_pipe_slot_ok_p3      (1'b0),
    .bi_pipe_evict_ok_p3     (1'b0),
    .bi_pipe_free_slot_p3    ('0),
    .bi_pipe_evict_slot_p3   ('0),
    .pipe_bi_slot_p3         (pipe_bi_slot_p3),
    .bi_pipe_hand_line_p3    ('0),
    .bi_pipe_hand_entry_p3   ('0),
    .pipe_bi_evict_valid_p3  (pipe_bi_evict_valid_p3),
    .pipe_bi_evict_line_p3   (pipe_bi_evict_line_p3),
    .pipe_bi_evict_hand_line_p3(pipe_bi_evict_hand_line_p3),
    .pipe_bi_evict_hand_entry_p3(pipe_bi_evict_hand_entry_p3),
    .pipe_bi_launch_valid_p3 (pipe_bi_launch_valid_p3),
    .pipe_bi_launch_p3       (pipe_bi_launch_p3),
    .pipe_bi_wait_valid_p3   (pipe_bi_wait_valid_p3),
    .pipe_bi_wait_way_p3     (pipe_bi_wait_way_p3),
    .pipe_bi_rsp_valid_p2    (pipe_bi_rsp_valid_p2),
    .pipe_bi_rsp_id_p2       (pipe_bi_rsp_id_p2),
    .pipe_bi_rsp_host_p2     (pipe_bi_rsp_host_p2),
    .pipe_bi_rsp_line_p2     (pipe_bi_rsp_line_p2),
    .bi_pipe_rsp_data_p2     (1'b0),
    .bi_pipe_rsp_wbuf_p2     ('0),
    .pipe_bi_rsp_valid_p3    (pipe_bi_rsp_valid_p3),
    .pipe_bi_rsp_id_p3       (pipe_bi_rsp_id_p3),
    .pipe_bi_rsp_host_p3     (pipe_bi_rsp_host_p3),
    .pipe_bi_rsp_dirty_p3    (pipe_bi_rsp_dirty_p3),
    .pipe_bi_rsp_poison_p3   (pipe_bi_rsp_poison_p3),
    .bi_pipe_rsp_expected_p3 (1'b0),
    .bi_pipe_rsp_last_p3     (1'b0),
    .bi_pipe_rsp_owner_kind_p3(SF_RD_NC),
    .bi_pipe_rsp_owner_host_p3('0),
    .pipe_disp_valid         (pipe_disp_valid),
    .pipe_disp               (pipe_disp),
    .pipe_wbuf_valid         (pipe_wbuf_valid),
    .pipe_wbuf_entry         (pipe_wbuf_entry),
    .pipe_wbuf_data          (pipe_wbuf_data),
    .pipe_wbuf_mask          (pipe_wbuf_mask),
    .pipe_ras_err_valid      (pipe_ras_err_valid),
    .pipe_ras_err            (pipe_ras_err)
  );

  lpc_firewall #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .MEDIA_EXTENTS  (MEDIA_EXTENTS),
    .EXTENT_SHIFT   (EXTENT_SHIFT),
    .LINE_W         (LineW),
    .FEATURE_DC     (FEATURE_DC)
  ) u_firewall (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_fw_line_p0      (pipe_fw_line_p0),
    .fw_pipe_mask_p1      (fw_pipe_mask_p1),
    .fw_pipe_shared_p1    (fw_pipe_shared_p1),
    .arb_fw_cfg_valid     (arb_fw_cfg_valid),
    .arb_fw_cfg           (arb_fw_cfg),
    .cap_home_cfg         (cap_home_cfg),
    .fw_arb_cfg_ready     (fw_arb_cfg_ready),
    .trk_fw_busy          (trk_fw_busy[HomeEntries-1:0]),
    .trk_fw_freed         (trk_fw_freed[HomeEntries-1:0]),
    .trk_fw_line          (trk_fw_line[HomeEntries-1:0]),
    .home_cap_drain_valid (home_cap_drain_valid),
    .home_cap_drain_extent(home_cap_drain_extent)
  );

  lpc_tracker #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .LINE_W         (LineW),
    .FEATURE_SF     (FEATURE_SF)
  ) u_tracker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .pipe_trk_line_p0         (pipe_trk_line_p0),
    .trk_pipe_hit_p1          (trk_pipe_hit_p1),
    .trk_pipe_hit_entry_p1    (trk_pipe_hit_entry_p1),
    .trk_pipe_free_entry_p1   (trk_pipe_free_entry_p1),
    .trk_arb_free_count       (trk_arb_free_count),
    .pipe_trk_alloc_valid_p2  (pipe_trk_alloc_valid_p2),
    .pipe_trk_alloc_entry_p2  (pipe_trk_alloc_entry_p2),
    .pipe_trk_op_p2           (pipe_trk_op_p2),
    .pipe_trk_background_p2   (pipe_trk_background_p2),
    .pipe_trk_denied_p2       (pipe_trk_denied_p2),
    .pipe_trk_pred_valid_p2   (pipe_trk_pred_valid_p2),
    .pipe_trk_pred_entry_p2   (pipe_trk_pred_entry_p2),
    .pipe_trk_shared_p2       (pipe_trk_shared_p2),
    .pipe_trk_evict_p2        (pipe_trk_evict_p2),
    .trk_pipe_start_p2        (trk_pipe_start_p2),
    .pipe_trk_replay_valid_p1 (pipe_trk_replay_valid_p1),
    .pipe_trk_replay_entry_p1 (pipe_trk_replay_entry_p1),
    .pipe_trk_replay_valid_p2 (pipe_trk_replay_valid_p2),
    .pipe_trk_replay_entry_p2 (pipe_trk_replay_entry_p2),
    .trk_pipe_replay_sf_done_p2(trk_pipe_replay_sf_done_p2),
    .trk_pipe_replay_write_p2 (trk_pipe_replay_write_p2),
    .trk_pipe_replay_poison_p2(trk_pipe_replay_poison_p2),
    .trk_pipe_replay_evict_p2 (trk_pipe_replay_evict_p2),
    .trk_pipe_replay_fresh_p2 (trk_pipe_replay_fresh_p2),
    .trk_pipe_replay_wbuf_p2  (trk_pipe_replay_wbuf_p2),
    .pipe_trk_sf_valid_p4     (pipe_trk_sf_valid_p4),
    .pipe_trk_sf_entry_p4     (pipe_trk_sf_entry_p4),
    .pipe_trk_sf_go_p4        (pipe_trk_sf_go_p4),
    .pipe_trk_sf_bi_p4        (pipe_trk_sf_bi_p4),
    .pipe_trk_sf_park_p4      (pipe_trk_sf_park_p4),
    .pipe_trk_sf_stale_p4     (pipe_trk_sf_stale_p4),
    .pipe_trk_sf_handover_p4  (pipe_trk_sf_handover_p4),
    .pipe_trk_hand_entry_p4   (pipe_trk_hand_entry_p4),
    .pipe_trk_evict_alloc_p4  (pipe_trk_evict_alloc_p4),
    .pipe_trk_evict_entry_p4  (pipe_trk_evict_entry_p4),
    .pipe_trk_evict_line_p4   (pipe_trk_evict_line_p4),
    .bi_trk_done_valid        (1'b0),
    .bi_trk_done_entry        ('0),
    .bi_trk_done_dirty        (1'b0),
    .bi_trk_done_poison       (1'b0),
    .bi_trk_done_evict        (1'b0),
    .bi_trk_done_hand_entry   ('0),
    .bi_trk_done_slot         ('0),
    .bi_trk_wake_valid        (1'b0),
    .bi_trk_wake_entry        ('0),
    .trk_bi_evict_free_valid  (trk_bi_evict_free_valid),
    .trk_bi_evict_free_slot   (trk_bi_evict_free_slot),
    .trk_bi_data_free_valid   (trk_bi_data_free_valid),
    .trk_bi_data_free_slot    (trk_bi_data_free_slot),
    .trk_arb_replay_valid     (trk_arb_replay_valid),
    .trk_arb_replay           (trk_arb_replay),
    .trk_arb_replay_background(trk_arb_replay_background),
    .arb_trk_replay_pop       (arb_trk_replay_pop),
    .disp_trk_rd_done_valid   (disp_trk_rd_done_valid),
    .disp_trk_rd_done_entry   (disp_trk_rd_done_entry),
    .disp_trk_wr_done_valid   (disp_trk_wr_done_valid),
    .disp_trk_wr_done_entry   (disp_trk_wr_done_entry),
    .disp_trk_wr_done_error   (disp_trk_wr_done_error),
    .buf_trk_fwd_done_valid   (buf_trk_fwd_done_valid),
    .buf_trk_fwd_done_entry   (buf_trk_fwd_done_entry),
    .buf_trk_fwd_room         (buf_trk_fwd_room),
    .trk_fwd_valid            (trk_fwd_valid),
    .trk_fwd                  (trk_fwd),
    .pipe_rsp_ndr_valid       (pipe_rsp_ndr_valid),
    .pipe_rsp_ndr             (pipe_rsp_ndr),
    .rsp_pipe_ndr_ready       (rsp_pipe_ndr_ready),
    .pipe_rsp_drs_valid       (pipe_rsp_drs_valid),
    .pipe_rsp_drs             (pipe_rsp_drs),
    .rsp_pipe_drs_ready       (rsp_pipe_drs_ready),
    .home_san_done_valid      (home_san_done_valid),
    .home_san_done            (home_san_done),
    .trk_fw_busy              (trk_fw_busy),
    .trk_fw_freed             (trk_fw_freed),
    .trk_fw_line              (trk_fw_line)
  );

  // Outputs that this testbench does not check, among them the advisory load
  // levels and the snoop-filter ports, which are idle in this build
  logic unused_outputs;
  assign unused_outputs = ^{home_san_done, pipe_disp, pipe_rsp_ndr.load, pipe_rsp_drs.load,
                            arb_bi_rsp_id_p0, pipe_sf_read_p1, pipe_sf_line_p1,
                            pipe_sf_turn_p3, pipe_sf_op_p3, pipe_bi_entry_p3, pipe_bi_turn_p3,
                            pipe_bi_slot_p3, pipe_bi_evict_valid_p3, pipe_bi_evict_line_p3,
                            pipe_bi_evict_hand_line_p3, pipe_bi_evict_hand_entry_p3,
                            pipe_bi_launch_valid_p3, pipe_bi_launch_p3, pipe_bi_wait_valid_p3,
                            pipe_bi_wait_way_p3, pipe_bi_rsp_valid_p2, pipe_bi_rsp_id_p2,
                            pipe_bi_rsp_host_p2, pipe_bi_rsp_line_p2, pipe_bi_rsp_valid_p3,
                            pipe_bi_rsp_id_p3, pipe_bi_rsp_host_p3,
                            pipe_bi_rsp_dirty_p3, pipe_bi_rsp_poison_p3, trk_bi_evict_free_valid,
                            trk_bi_data_free_valid, trk_bi_data_free_slot,
                            trk_bi_evict_free_slot};

  // The release snapshot covers the request entries alone
  if (FEATURE_SF) begin : g_evict_unused
    logic unused_evict;
    assign unused_evict = ^{trk_fw_busy[TrackerEntries-1:HomeEntries],
                            trk_fw_freed[TrackerEntries-1:HomeEntries],
                            trk_fw_line[TrackerEntries-1:HomeEntries]};
  end

  // Transactions of the reference model
  typedef struct {
    int               host;
    int               tag;
    opcode_e          opcode;
    meta_e            meta;
    bit               background;
    int               line;
    logic [DataW-1:0] data;
    logic [MaskW-1:0] mask;
    logic [DataW-1:0] expected;
    bit               denied;
    bit               popped;
    bit               dispatched;
    bit               released;
    bit               forwarded;
    bit               done;
    bit               write_error;
    int               entry;
    int               readers;
  } txn_t;

  txn_t                    txns              [      MaxTxns];
  int                      txn_count;
  int                      tag_txn           [int];
  int                      host_queue        [    NUM_HOSTS] [$];
  int                      host_outstanding  [    NUM_HOSTS];
  int                      host_next_tag     [    NUM_HOSTS];
  int                      line_order        [int]           [$];
  logic    [    DataW-1:0] model_mem         [int];
  logic    [    DataW-1:0] media_mem         [int];
  logic    [NUM_HOSTS-1:0] model_mask        [MEDIA_EXTENTS];
  int                      wbuf_expect       [            $];
  int                      errors;
  int                      denied_count;
  int                      err_records;
  int                      forwards;
  int                      completed;
  int                      replay_forwards;

  // Media model by entry
  logic    [    DataW-1:0] slot_data         [TrackerEntries];
  logic    [    MaskW-1:0] slot_mask         [TrackerEntries];
  bit                      media_busy        [TrackerEntries];
  longint                  media_due         [TrackerEntries];
  int                      media_txn         [TrackerEntries];
  bit                      fwd_busy          [TrackerEntries];
  longint                  fwd_due           [TrackerEntries];
  int                      fwd_txn           [TrackerEntries];
  int                      rd_events         [            $];
  int                      wr_events         [            $];
  int                      fwd_events        [            $];
  int                      fwd_hold;
  int                      fwd_room_pct;
  int                      error_line;
  int                      birsp_expected;
  int                      birsp_records;
  longint                  bg_offered_at;
  longint                  bg_longest_wait;
  int                      bg_passed;
  int                      bg_most_passed;
  bit                      media_hold;
  int                      media_latency_max;
  int                      bg_media_latency;
  bit   [   NUM_HOSTS-1:0] host_bg_seen;
  int                      host_since_bg     [   NUM_HOSTS];

  // Background and configuration sources
  int                      bg_queue          [            $];
  int                      bg_current;
  cfg_op_t                 cfg_queue         [            $];
  int                      release_snapshot  [            $];
  int                      release_extent;
  bit                      release_pending;
  int                      drains_seen;
  int                      drain_others_open;

  // Report a failed check
  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic logic [DataW-1:0] random_line();
    logic [DataW-1:0] value;
    for (int w = 0; w < DataW / 32; w++) begin
      value[w*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [DataW-1:0] merge(logic [DataW-1:0] old_data, logic [DataW-1:0] new_data,
                                             logic [MaskW-1:0] mask);
    logic [DataW-1:0] value;
    for (int b = 0; b < MaskW; b++) begin
      value[b*8+:8] = mask[b] ? new_data[b*8+:8] : old_data[b*8+:8];
    end
    return value;
  endfunction

  function automatic logic [DataW-1:0] mem_read(ref logic [DataW-1:0] mem[int], input int line);
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  function automatic int extent_of(int line);
    return line / ExtentLines;
  endfunction

  function automatic txn_t blank_txn();
    txn_t t;
    t.host        = 0;
    t.tag         = 0;
    t.opcode      = OP_RD;
    t.meta        = META_NC;
    t.background  = 1'b0;
    t.line        = 0;
    t.data        = '0;
    t.mask        = '1;
    t.expected    = '0;
    t.denied      = 1'b0;
    t.popped      = 1'b0;
    t.dispatched  = 1'b0;
    t.released    = 1'b0;
    t.forwarded   = 1'b0;
    t.done        = 1'b0;
    t.write_error = 1'b0;
    t.entry       = -1;
    t.readers     = -1;
    return t;
  endfunction

  // Create a host request
  function automatic int new_req(int host, opcode_e opcode, meta_e meta, int line);
    int id;
    id                                 = txn_count++;
    txns[id]                           = blank_txn();
    txns[id].host                      = host;
    txns[id].tag                       = host_next_tag[host];
    txns[id].opcode                    = opcode;
    txns[id].meta                      = meta;
    txns[id].line                      = line;
    txns[id].data                      = random_line();
    txns[id].mask                      = (opcode == OP_WRP) ? {$urandom, $urandom} : '1;
    txns[id].entry                     = -1;
    txns[id].readers                   = -1;
    host_next_tag[host]                = (host_next_tag[host] + 1) % NumTags;
    tag_txn[host*NumTags+txns[id].tag] = id;
    host_outstanding[host]++;
    host_queue[host].push_back(id);
    return id;
  endfunction

  function automatic int new_bg(bg_kind_e kind, int line);
    int id;
    id                  = txn_count++;
    txns[id]            = blank_txn();
    txns[id].background = 1'b1;
    txns[id].opcode     = (kind == BG_ZERO_WRITE) ? OP_WR : OP_RD;
    txns[id].line       = line;
    txns[id].mask       = '1;
    txns[id].entry      = -1;
    txns[id].readers    = -1;
    bg_queue.push_back(id);
    return id;
  endfunction

  // Last op ahead on the line
  function automatic int previous_on_line(int id);
    int line;
    int prev;
    line = txns[id].line;
    prev = -1;
    foreach (line_order[line][i]) begin
      if (line_order[line][i] == id) begin
        return prev;
      end
      prev = line_order[line][i];
    end
    return -2;
  endfunction

  // Every older op on the line must have reached its release point
  function automatic void check_release_order(int id, string what);
    int line;
    line = txns[id].line;
    foreach (line_order[line][i]) begin
      if (line_order[line][i] == id) begin
        return;
      end
      if (!txns[line_order[line][i]].released) begin
        fail($sformatf(
             "%s of txn %0d (line %0h) before older txn %0d was released",
             what,
             id,
             line,
             line_order[line][i]
             ));
        return;
      end
    end
    fail($sformatf("%s of txn %0d not in its line order", what, id));
  endfunction

  function automatic void release_txn(int id);
    txns[id].released = 1'b1;
    if (txns[id].readers >= 0) begin
      txns[txns[id].readers].released = 1'b1;
    end
  endfunction

  function automatic void finish_txn(int id, string what);
    if (txns[id].done) begin
      fail(
        $sformatf(
        "second response (%s) for txn %0d host %0d tag %0h", what, id, txns[id].host, txns[id].tag
        ));
    end
    txns[id].done = 1'b1;
    completed++;
    if (!txns[id].background) begin
      host_outstanding[txns[id].host]--;
    end
  endfunction

  // Admit at P0
  function automatic void admit(int id);
    int line;
    line            = txns[id].line;
    txns[id].popped = 1'b1;
    if (txns[id].denied) begin
      denied_count++;
      return;
    end
    line_order[line].push_back(id);
    if (txns[id].opcode == OP_RD) begin
      txns[id].expected = mem_read(model_mem, line);
    end else begin
      model_mem[line] =
        merge(mem_read(model_mem, line), txns[id].background ? '0 : txns[id].data, txns[id].mask);
      wbuf_expect.push_back(id);
    end
  endfunction

  function automatic bit host_allowed(int host, int line);
    if (!FEATURE_DC) begin
      return 1'b1;
    end
    return model_mask[extent_of(line)][host];
  endfunction

  // Drop finished ops
  function automatic void prune_lines();
    foreach (line_order[line]) begin
      while (line_order[line].size() > 1 && txns[line_order[line][0]].released &&
             txns[line_order[line][0]].done) begin
        void'(line_order[line].pop_front());
      end
    end
  endfunction

  // Testbench engine
  always @(posedge clk) begin
    if (rst_n) begin
      // Admit popped host requests
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (home_xbar_req_pop[h]) begin
          int id;
          if (!xbar_home_req_valid[h] || host_queue[h].size() == 0) begin
            fail($sformatf("pop of empty host %0d head", h));
          end else begin
            id              = host_queue[h].pop_front();
            txns[id].denied = !host_allowed(h, txns[id].line);
            admit(id);
          end
        end
        if (home_xbar_birsp_pop[h]) begin
          if (!xbar_home_birsp_valid[h]) begin
            fail($sformatf("BIRSP pop for host %0d with none offered", h));
          end
          birsp_expected++;
          xbar_home_birsp_valid[h] <= 1'b0;
        end
      end

      // Admit background ops
      if (home_san_bg_ready) begin
        if (!san_home_bg_valid || bg_queue.size() == 0) begin
          fail("background ready with no op offered");
        end else begin
          bg_current = bg_queue.pop_front();
          admit(bg_current);
          if (cycle - bg_offered_at > bg_longest_wait) begin
            bg_longest_wait = cycle - bg_offered_at;
          end
          if (bg_passed > bg_most_passed) begin
            bg_most_passed = bg_passed;
          end
        end
        bg_passed = 0;
      end else if (!san_home_bg_valid) begin
        bg_passed = 0;
      end else if (home_xbar_req_pop != '0) begin
        bg_passed++;
      end

      // Background pick spacing
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (!xbar_home_req_valid[h] || home_xbar_req_pop[h]) begin
          host_bg_seen[h]  = 1'b0;
          host_since_bg[h] = 0;
        end else if (home_san_bg_ready) begin
          if (host_bg_seen[h] && host_since_bg[h] < 32) begin
            fail($sformatf("host %0d passed by a second background op after %0d other ops", h,
                           host_since_bg[h]));
          end
          host_bg_seen[h]  = 1'b1;
          host_since_bg[h] = 0;
        end else if (arb_pipe_valid_p0) begin
          host_since_bg[h]++;
        end
      end

      // Apply configuration ops
      if (home_cap_cfg_ready) begin
        cfg_op_t op;
        if (!cap_home_cfg_valid || cfg_queue.size() == 0) begin
          fail("configuration ready with no op offered");
        end else begin
          op = cfg_queue.pop_front();
          case (op.kind)
            CFG_ALLOCATE: model_mask[int'(op.extent)] = op.hosts[NUM_HOSTS-1:0];
            CFG_RELEASE: begin
              model_mask[int'(op.extent)] = '0;
              release_snapshot.delete();
              for (int i = 0; i < txn_count; i++) begin
                if (txns[i].popped && !txns[i].done &&
                    extent_of(txns[i].line) == int'(op.extent)) begin
                  release_snapshot.push_back(i);
                end
              end
              release_extent  = int'(op.extent);
              release_pending = 1'b1;
            end
            default: begin
            end
          endcase
        end
      end

      // Record write-buffer fills
      if (pipe_wbuf_valid) begin
        int id;
        int entry;
        entry = int'(pipe_wbuf_entry);
        if (fwd_busy[entry]) begin
          fail($sformatf("slot %0d overwritten while a forward from it is pending", entry));
        end
        if (wbuf_expect.size() == 0) begin
          fail("write-buffer fill with no write admitted");
        end else begin
          id             = wbuf_expect.pop_front();
          txns[id].entry = entry;
          if (pipe_wbuf_data !== (txns[id].background ? '0 : txns[id].data) ||
              pipe_wbuf_mask !== txns[id].mask) begin
            fail($sformatf("write-buffer fill of txn %0d carries wrong data or mask", id));
          end
        end
        slot_data[entry] = pipe_wbuf_data;
        slot_mask[entry] = pipe_wbuf_mask;
      end

      // Start media ops
      if (pipe_disp_valid) begin
        int id;
        int entry;
        entry = int'(pipe_disp.entry);
        if (pipe_disp.background) begin
          id = bg_current;
        end else if (tag_txn.exists(int'(pipe_disp.host) * NumTags + int'(pipe_disp.tag))) begin
          id = tag_txn[int'(pipe_disp.host)*NumTags+int'(pipe_disp.tag)];
        end else begin
          id = -1;
        end
        if (id < 0 || !txns[id].popped || txns[id].denied || txns[id].dispatched) begin
          fail($sformatf("unexpected media op host %0d tag %0h", pipe_disp.host, pipe_disp.tag));
        end else if (pipe_disp.write != (txns[id].opcode != OP_RD) ||
                     int'(pipe_disp.line) != txns[id].line) begin
          fail($sformatf("media op of txn %0d has wrong kind or line", id));
        end else begin
          check_release_order(id, "media op");
          txns[id].dispatched = 1'b1;
          if (txns[id].opcode != OP_RD && txns[id].entry != entry) begin
            fail($sformatf(
                 "write txn %0d issued from entry %0d, filled %0d", id, entry, txns[id].entry));
          end
          txns[id].entry = entry;
          if (media_busy[entry]) begin
            fail($sformatf("entry %0d issued twice", entry));
          end
          media_busy[entry] = 1'b1;
          media_txn[entry] = id;
          media_due[entry] = media_hold ? Hold :
            cycle + longint'($urandom_range(2, media_latency_max));
          if (txns[id].background && bg_media_latency > 0 && !media_hold) begin
            media_due[entry] = cycle + longint'(bg_media_latency);
          end
        end
      end

      // Start forwards
      if (u_tracker.replay_fwd) begin
        replay_forwards++;
      end
      if (trk_fwd_valid) begin
        int id;
        int src;
        int prev;
        src = int'(trk_fwd.source);
        id = tag_txn.exists(int'(trk_fwd.host) * NumTags + int'(trk_fwd.tag)) ?
          tag_txn[int'(trk_fwd.host)*NumTags+int'(trk_fwd.tag)] : -1;
        if (id < 0 || !txns[id].popped || txns[id].opcode != OP_RD || txns[id].dispatched ||
            txns[id].forwarded) begin
          fail($sformatf("unexpected forward to host %0d tag %0h", trk_fwd.host, trk_fwd.tag));
        end else begin
          prev = previous_on_line(id);
          if (prev < 0 || txns[prev].opcode != OP_WR || txns[prev].meta == META_WB ||
              txns[prev].background || txns[prev].entry != src || !txns[prev].dispatched) begin
            fail($sformatf(
                 "forward of txn %0d from slot %0d is not from an issued full write", id, src));
          end else begin
            txns[prev].readers = id;
            if (txns[prev].released) begin
              txns[id].released = 1'b1;
            end
          end
          if (fwd_busy[src]) begin
            fail($sformatf("second forward from slot %0d", src));
          end
          txns[id].forwarded = 1'b1;
          forwards++;
          fwd_busy[src] = 1'b1;
          fwd_txn[src] = id;
          fwd_due[src] = cycle +
            ((fwd_hold > 0) ? longint'(fwd_hold) : longint'($urandom_range(0, 6)));
        end
      end

      // Check local NDRs
      if (pipe_rsp_ndr_valid) begin
        int id;
        if (!rsp_pipe_ndr_ready[int'(pipe_rsp_ndr.host)]) begin
          fail($sformatf("NDR to host %0d without room", pipe_rsp_ndr.host));
        end
        id = tag_txn.exists(int'(pipe_rsp_ndr.host) * NumTags + int'(pipe_rsp_ndr.tag)) ?
          tag_txn[int'(pipe_rsp_ndr.host)*NumTags+int'(pipe_rsp_ndr.tag)] : -1;
        if (id < 0 || !txns[id].popped || txns[id].opcode == OP_RD) begin
          fail($sformatf("unexpected NDR host %0d tag %0h", pipe_rsp_ndr.host, pipe_rsp_ndr.tag));
        end else begin
          if (pipe_rsp_ndr.poison != (txns[id].denied || txns[id].write_error)) begin
            fail($sformatf("NDR of txn %0d has poison %0b", id, pipe_rsp_ndr.poison));
          end
          if (!txns[id].denied && !txns[id].released) begin
            fail($sformatf("NDR of txn %0d before its B response", id));
          end
          finish_txn(id, "NDR");
        end
      end

      // Check local DRSs
      if (pipe_rsp_drs_valid) begin
        int id;
        if (!rsp_pipe_drs_ready[int'(pipe_rsp_drs.host)]) begin
          fail($sformatf("DRS to host %0d without room", pipe_rsp_drs.host));
        end
        id = tag_txn.exists(int'(pipe_rsp_drs.host) * NumTags + int'(pipe_rsp_drs.tag)) ?
          tag_txn[int'(pipe_rsp_drs.host)*NumTags+int'(pipe_rsp_drs.tag)] : -1;
        if (id < 0 || !txns[id].denied || txns[id].opcode != OP_RD) begin
          fail($sformatf(
               "unexpected local DRS host %0d tag %0h", pipe_rsp_drs.host, pipe_rsp_drs.tag));
        end else begin
          if (!pipe_rsp_drs.poison || pipe_rsp_drs.data != '0) begin
            fail($sformatf("denied DRS of txn %0d not poisoned zero data", id));
          end
          finish_txn(id, "denied DRS");
        end
      end

      // Check background completions
      if (home_san_done_valid) begin
        if (bg_current < 0 || !txns[bg_current].released ||
            int'(home_san_done.line) != txns[bg_current].line) begin
          fail("unexpected background completion");
        end else begin
          finish_txn(bg_current, "background done");
          bg_current = -1;
        end
      end

      // Check error records
      if (pipe_ras_err_valid && pipe_ras_err.kind == err_type_e'(4'd9)) begin
        birsp_records++;
        if (birsp_records > birsp_expected || pipe_ras_err.source != SRC_HOME) begin
          fail("unexpected BIRSP error record");
        end
      end else if (pipe_ras_err_valid) begin
        int id;
        err_records++;
        id = tag_txn.exists(int'(pipe_ras_err.host) * NumTags + int'(pipe_ras_err.tag)) ?
          tag_txn[int'(pipe_ras_err.host)*NumTags+int'(pipe_ras_err.tag)] : -1;
        if (id < 0 || !txns[id].denied || pipe_ras_err.kind != ERR_DENIED ||
            pipe_ras_err.source != SRC_HOME || pipe_ras_err.port != MediaW'(1) ||
            pipe_ras_err.addr != HpaW'(longint'(txns[id].line) << LineOffsetW)) begin
          fail($sformatf(
               "unexpected error record host %0d tag %0h", pipe_ras_err.host, pipe_ras_err.tag));
        end
      end

      // Check release drains
      if (home_cap_drain_valid) begin
        drains_seen++;
        if (!release_pending || int'(home_cap_drain_extent) != release_extent) begin
          fail($sformatf("unexpected drain of extent %0d", home_cap_drain_extent));
        end
        for (int i = 0; i < txn_count; i++) begin
          if (txns[i].popped && !txns[i].done && extent_of(txns[i].line) != release_extent) begin
            drain_others_open++;
          end
        end
        foreach (release_snapshot[i]) begin
          if (!txns[release_snapshot[i]].done) begin
            fail($sformatf(
                 "drain of extent %0d before txn %0d finished", release_extent, release_snapshot[i]
                 ));
          end
        end
        release_pending = 1'b0;
      end

      // Complete due media ops
      begin
        bit read_taken;
        bit write_taken;
        read_taken  = 1'b0;
        write_taken = 1'b0;
        for (int e = 0; e < TrackerEntries; e++) begin
          if (media_busy[e] && media_due[e] <= cycle) begin
            int id;
            id = media_txn[e];
            if (txns[id].opcode == OP_RD && !read_taken) begin
              read_taken    = 1'b1;
              media_busy[e] = 1'b0;
              rd_events.push_back(e);
              release_txn(id);
              if (!txns[id].background) begin
                if (mem_read(media_mem, txns[id].line) !== txns[id].expected) begin
                  fail($sformatf(
                       "read txn %0d host %0d line %0h returned stale data",
                       id,
                       txns[id].host,
                       txns[id].line
                       ));
                end
                finish_txn(id, "media DRS");
              end
            end else if (txns[id].opcode != OP_RD && !write_taken) begin
              write_taken = 1'b1;
              media_busy[e] = 1'b0;
              media_mem[txns[id].line] =
                merge(mem_read(media_mem, txns[id].line), slot_data[e], slot_mask[e]);
              txns[id].write_error = (txns[id].line == error_line);
              wr_events.push_back(txns[id].write_error ? -e - 1 : e);
              release_txn(id);
            end
          end
        end
      end

      // Copy forwarded slots
      for (int e = 0; e < TrackerEntries; e++) begin
        if (fwd_busy[e] && fwd_due[e] <= cycle) begin
          int id;
          id = fwd_txn[e];
          if (slot_data[e] !== txns[id].expected) begin
            fail(
              $sformatf(
              "forwarded read txn %0d host %0d got wrong data from slot %0d", id, txns[id].host, e
              ));
          end
          finish_txn(id, "forwarded DRS");
          fwd_busy[e] = 1'b0;
          fwd_events.push_back(e);
          break;
        end
      end

      prune_lines();
    end

    // Drive the completion events
    disp_trk_rd_done_valid <= 1'b0;
    disp_trk_wr_done_valid <= 1'b0;
    buf_trk_fwd_done_valid <= 1'b0;
    disp_trk_wr_done_error <= 1'b0;
    if (rd_events.size() != 0) begin
      disp_trk_rd_done_valid <= 1'b1;
      disp_trk_rd_done_entry <= TrackerIndexW'(rd_events.pop_front());
    end
    if (wr_events.size() != 0) begin
      int event_entry;
      event_entry = wr_events.pop_front();
      disp_trk_wr_done_valid <= 1'b1;
      disp_trk_wr_done_error <= (event_entry < 0);
      disp_trk_wr_done_entry <= TrackerIndexW'((event_entry < 0) ? -event_entry - 1 : event_entry);
    end
    if (fwd_events.size() != 0) begin
      buf_trk_fwd_done_valid <= 1'b1;
      buf_trk_fwd_done_entry <= TrackerIndexW'(fwd_events.pop_front());
    end

    // Drive heads and room
    for (int h = 0; h < NUM_HOSTS; h++) begin
      xbar_home_req_valid[h] <= (host_queue[h].size() != 0);
      if (host_queue[h].size() != 0) begin
        int       id;
        dec_req_t req;
        id         = host_queue[h][0];
        req        = '0;
        req.host   = HostW'(h);
        req.tag    = TagW'(txns[id].tag);
        req.opcode = txns[id].opcode;
        req.meta   = txns[id].meta;
        req.home   = MediaW'(1);
        req.line   = LocalLineW'(txns[id].line);
        req.mask   = txns[id].mask;
        req.data   = txns[id].data;
        xbar_home_req[h] <= req;
      end
      rsp_pipe_ndr_ready[h] <= ($urandom_range(0, 3) != 0);
      rsp_pipe_drs_ready[h] <= ($urandom_range(0, 3) != 0);
      buf_trk_fwd_room[h]   <= ($urandom_range(0, 99) < fwd_room_pct);
    end
    if (bg_queue.size() == 0 || home_san_bg_ready) begin
      bg_offered_at <= cycle + 1;
    end
    san_home_bg_valid <= (bg_queue.size() != 0);
    if (bg_queue.size() != 0) begin
      san_home_bg.kind <= (txns[bg_queue[0]].opcode == OP_WR) ? BG_ZERO_WRITE : BG_SCRUB_READ;
      san_home_bg.line <= LocalLineW'(txns[bg_queue[0]].line);
    end
    cap_home_cfg_valid <= (cfg_queue.size() != 0);
    if (cfg_queue.size() != 0) begin
      cap_home_cfg <= cfg_queue[0];
    end
  end

  // Wait some cycles
  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Wait for admitted ops
  task automatic drain(string phase);
    longint start;
    start = cycle;
    forever begin
      bit busy;
      @(negedge clk);
      busy = (bg_queue.size() != 0) || (bg_current >= 0) || (cfg_queue.size() != 0);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        busy |= (host_outstanding[h] != 0);
      end
      if (!busy && trk_arb_free_count == CountW'(HomeEntries) && !pipe_arb_busy) begin
        break;
      end
      if (cycle - start > 20000) begin
        fail($sformatf("%s: ops still outstanding after 20000 cycles", phase));
        for (int i = 0; i < txn_count; i++) begin
          if (!txns[i].done && txns[i].popped && !txns[i].denied) begin
            $display("  txn %0d host %0d tag %0h op %0d line %0h disp %0b rel %0b fwd %0b", i,
                     txns[i].host, txns[i].tag, txns[i].opcode, txns[i].line, txns[i].dispatched,
                     txns[i].released, txns[i].forwarded);
          end
        end
        $display("TEST FAILED");
        $fatal(1, "hang");
      end
    end
    $display("[%0d] %s: done, %0d ops finished, %0d forwarded, %0d denied, errors %0d", cycle,
             phase, completed, forwards, denied_count, errors);
  endtask

  task automatic wait_dispatched(int id);
    while (!txns[id].dispatched) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_popped(int id);
    while (!txns[id].popped) begin
      @(negedge clk);
    end
  endtask

  task automatic cfg(cfg_kind_e kind, int extent, logic [MaxHosts-1:0] hosts);
    cfg_op_t op;
    op.kind   = kind;
    op.extent = ExtentIndexW'(extent);
    op.hosts  = hosts;
    op.shared = 1'b0;
    cfg_queue.push_back(op);
  endtask

  function automatic int hot_line(int index);
    // Test lines and extents
    case (index)
      0: return ExtentLines + 5;
      1: return ExtentLines + 9;
      2: return 2 * ExtentLines + 7;
      3: return 3 * ExtentLines + 1;
      default: return ExtentLines + 33;
    endcase
  endfunction

  // Favour shared lines
  function automatic int random_hot_line();
    case ($urandom_range(
      0, 9
    ))
      0, 1, 2: return hot_line(0);
      3, 4, 5: return hot_line(1);
      6, 7:    return hot_line(4);
      8:       return hot_line(2);
      default: return hot_line(3);
    endcase
  endfunction

  // Keep a forwarded read from letting the next write pass its source
  task automatic test_forward_chain();
    int w1;
    int r1;
    int w2;
    int line;
    $display("[%0d] directed: write, forwarded read, write on one line", cycle);
    fwd_room_pct = 100;
    line       = hot_line(0);
    media_hold = 1'b1;
    w1         = new_req(0, OP_WR, META_NC, line);
    wait_dispatched(w1);
    media_hold = 1'b0;
    r1         = new_req(0, OP_RD, META_NC, line);
    w2         = new_req(0, OP_WR, META_NC, line);
    idle(40);
    if (!txns[r1].forwarded) begin
      fail("read behind an issued full write was not forwarded");
    end
    if (txns[w2].dispatched) begin
      fail("second write issued before the first write's B response");
    end
    media_due[txns[w1].entry] = cycle;
    drain("forward chain");
    fwd_room_pct = 85;
  endtask

  // A read whose host has no read-buffer room for the copy is served from media
  // after the write, and a write behind it waits for its R data
  task automatic test_forward_no_room();
    int w1;
    int r1;
    int w2;
    int line;
    $display("[%0d] directed: read behind an issued full write without read-buffer room", cycle);
    fwd_room_pct = 0;
    line       = hot_line(0);
    media_hold = 1'b1;
    w1         = new_req(0, OP_WR, META_NC, line);
    wait_dispatched(w1);
    r1         = new_req(1 % NUM_HOSTS, OP_RD, META_NC, line);
    w2         = new_req(0, OP_WR, META_NC, line);
    idle(40);
    if (txns[r1].forwarded || txns[r1].dispatched) begin
      fail("read without read-buffer room was forwarded or issued before the write's B");
    end
    if (txns[w2].dispatched) begin
      fail("second write issued before the first write's B response");
    end
    media_hold = 1'b0;
    media_due[txns[w1].entry] = cycle;
    wait_dispatched(r1);
    if (txns[w2].dispatched) begin
      fail("second write issued before the read behind the first write had its data");
    end
    drain("forward without room");
    if (txns[r1].forwarded || !txns[r1].done) begin
      fail("read without read-buffer room did not complete from media");
    end
    fwd_room_pct = 85;
  endtask

  // Release between compare and link
  task automatic test_release_bypass();
    $display("[%0d] directed: tail released around the link of a new op", cycle);
    for (int d = 0; d < 6; d++) begin
      for (int kind = 0; kind < 4; kind++) begin
        int first;
        int second;
        int line;
        line       = hot_line(1);
        media_hold = 1'b1;
        first      = new_req(0, (kind < 2) ? OP_WR : OP_RD, META_NC, line);
        wait_dispatched(first);
        media_hold = 1'b0;
        second     = new_req(1 % NUM_HOSTS, (kind % 2 == 0) ? OP_RD : OP_WR, META_NC, line);
        wait_popped(second);
        media_due[txns[first].entry] = cycle + longint'(d) - 1;
        drain($sformatf("release bypass delay %0d kind %0d", d, kind));
      end
    end
  endtask

  // Free an entry once its read data is buffered
  // Every request entry of the home is filled with a read held at media, one line each.
  task automatic test_read_free();
    int ids[$];
    $display("[%0d] directed: reads fill all %0d entries and free them at R data", cycle,
             HomeEntries);
    if (trk_arb_free_count != CountW'(HomeEntries)) begin
      fail($sformatf("%0d entries free before the fill, %0d expected", trk_arb_free_count,
                     HomeEntries));
    end
    media_hold    = 1'b1;
    fill_deadline = cycle + 4 * longint'(HomeEntries) + 200;
    for (int i = 0; i < int'(HomeEntries); i++) begin
      ids.push_back(new_req(i % NUM_HOSTS, OP_RD, META_NC, ExtentLines + 64 + i));
      if (host_queue[i%NUM_HOSTS].size() >= HostDepth) begin
        wait_popped(ids[$]);
      end
    end
    foreach (ids[i]) begin
      wait_dispatched(ids[i]);
    end
    fill_deadline = 0;
    media_hold    = 1'b0;
    idle(4);
    $display("[%0d] read free: %0d reads at media, %0d entries free", cycle, ids.size(),
             trk_arb_free_count);
    if (trk_arb_free_count != '0) begin
      fail($sformatf("%0d entries free with every entry a waiting read", trk_arb_free_count));
    end
    foreach (ids[i]) begin
      media_due[txns[ids[i]].entry] = cycle;
    end
    idle(int'(HomeEntries) + 4);
    if (trk_arb_free_count != CountW'(HomeEntries)) begin
      fail("reads did not free their entries at R data");
    end
    drain("read free");
  endtask

  // A forwarded slot must survive its write's completion and reuse of entries
  task automatic test_forward_slot();
    int w;
    int r;
    int others[$];
    $display("[%0d] directed: forwarding source slot held until copied", cycle);
    fwd_room_pct = 100;
    fwd_hold   = 200;
    media_hold = 1'b1;
    w          = new_req(0, OP_WR, META_NC, hot_line(0));
    wait_dispatched(w);
    media_hold = 1'b0;
    r          = new_req(0, OP_RD, META_NC, hot_line(0));
    while (!txns[r].forwarded) begin
      @(negedge clk);
    end
    media_due[txns[w].entry] = cycle;
    while (!txns[w].done) begin
      @(negedge clk);
    end
    fwd_hold = 0;
    for (int i = 0; i < 3 * int'(HomeEntries); i++) begin
      others.push_back(new_req(1 % NUM_HOSTS, OP_WR, META_NC, ExtentLines + 128 + (i % 7)));
      if (host_queue[1%NUM_HOSTS].size() >= HostDepth) begin
        wait_popped(others[$]);
      end
    end
    drain("forward slot");
    if (!txns[r].done) begin
      fail("forwarded read never completed");
    end
    fwd_room_pct = 85;
  endtask

  // Dropped stray BIRSP
  task automatic test_birsp_drop();
    birsp_msg_t msg;
    $display("[%0d] directed: BIRSP with no back-invalidate outstanding", cycle);
    msg                                = '0;
    msg.host                           = HostW'(NUM_HOSTS - 1);
    msg.dirty                          = 1'b1;
    xbar_home_birsp[NUM_HOSTS-1]       = msg;
    xbar_home_birsp_valid[NUM_HOSTS-1] = 1'b1;
    idle(10);
    if (birsp_expected != 1 || birsp_records != 1) begin
      fail($sformatf("BIRSP popped %0d times with %0d records", birsp_expected, birsp_records));
    end
  endtask

  // Write error NDR
  task automatic test_write_error();
    int w;
    $display("[%0d] directed: write with an error B response", cycle);
    error_line = ExtentLines + 200;
    w          = new_req(0, OP_WR, META_NC, error_line);
    drain("write error");
    if (!txns[w].write_error) begin
      fail("write error was not injected");
    end
    error_line = -1;
  endtask

  // Background age bound
  task automatic test_background_age();
    int ops;
    $display("[%0d] directed: background op under a host flood", cycle);
    bg_longest_wait   = 0;
    bg_most_passed    = 0;
    media_latency_max = 8;
    ops               = 0;
    while (ops < 600) begin
      @(negedge clk);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (host_queue[h].size() < HostDepth && host_outstanding[h] < HostLimit) begin
          void'(new_req(h, OP_RD, META_NC, ExtentLines + 64 + ($urandom_range(0, 63))));
          ops++;
        end
      end
      if (bg_queue.size() == 0 && bg_current < 0) begin
        void'(new_bg(BG_SCRUB_READ, ExtentLines + 150));
      end
    end
    drain("background age");
    media_latency_max = 30;
    $display("[%0d] background age: longest wait %0d cycles and %0d host requests", cycle,
             bg_longest_wait, bg_most_passed);
    if (bg_most_passed > 32) begin
      fail($sformatf("background op passed over by %0d host requests", bg_most_passed));
    end
  endtask

  // Background ops always offered at a home whose tracker frees an entry about
  // once every 40 cycles, so picks come far less often than cycles
  task automatic test_background_rare_slots();
    int ops;
    int lines;
    $display("[%0d] directed: background ops beside a host flood with rare slots", cycle);
    bg_most_passed    = 0;
    media_latency_max = 80 * HomeEntries;
    bg_media_latency  = 2;
    ops               = 0;
    lines             = 0;
    while (ops < 40 * NUM_HOSTS) begin
      @(negedge clk);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (host_queue[h].size() < HostDepth && host_outstanding[h] < HostLimit) begin
          void'(new_req(h, OP_RD, META_NC, ExtentLines + 64 + ($urandom_range(0, 63))));
          ops++;
        end
      end
      if (bg_queue.size() == 0 && bg_current < 0) begin
        void'(new_bg(BG_SCRUB_READ, ExtentLines + 150 + (lines % 8)));
        lines++;
      end
    end
    drain("background rare slots");
    media_latency_max = 30;
    bg_media_latency  = 0;
    $display("[%0d] background rare slots: %0d background ops, at most %0d host requests passed one",
             cycle, lines, bg_most_passed);
    if (bg_most_passed > 32) begin
      fail($sformatf("background op passed over by %0d host requests", bg_most_passed));
    end
  endtask

  // Random same-line traffic
  task automatic test_random(int ops);
    int issued;
    int reported;
    bit released;
    $display("[%0d] random: %0d ops on %0d lines from %0d hosts", cycle, ops, HotLines, NUM_HOSTS);
    issued   = 0;
    reported = 0;
    released = 1'b0;
    while (issued < ops) begin
      @(negedge clk);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (host_queue[h].size() < HostDepth && host_outstanding[h] < HostLimit && $urandom_range(
            0, 3
          ) != 0) begin
          opcode_e opcode;
          meta_e   meta;
          int      pick;
          pick   = $urandom_range(0, 99);
          opcode = (pick < 45) ? OP_RD : (pick < 80) ? OP_WR : OP_WRP;
          meta   = META_NC;
          if (opcode == OP_RD) begin
            meta = meta_e'($urandom_range(0, 3));
          end else if ($urandom_range(0, 9) == 0) begin
            meta = META_WB;
          end
          void'(new_req(h, opcode, meta, random_hot_line()));
          issued++;
        end
      end
      if (bg_queue.size() == 0 && bg_current < 0 && $urandom_range(0, 150) == 0) begin
        void'(new_bg(
          ($urandom_range(
            0, 1
          ) == 0) ? BG_ZERO_WRITE : BG_SCRUB_READ,
          hot_line(
            $urandom_range(0, HotLines - 1))
        ));
      end
      if (FEATURE_DC && !released && issued > ops / 2) begin
        cfg(CFG_RELEASE, 2, '0);
        released = 1'b1;
      end
      if (FEATURE_DC && released && !release_pending && cfg_queue.size() == 0 &&
          model_mask[2] == '0 && drains_seen == 1) begin
        cfg(CFG_FREE, 2, '0);
        cfg(CFG_ALLOCATE, 2, MaxHosts'(6));
        drains_seen++;
      end
      if (issued / 1000 != reported) begin
        reported = issued / 1000;
        $display("[%0d] random: %0d ops offered, %0d finished", cycle, issued, completed);
      end
    end
    drain("random");
    $display("[%0d] random: %0d release drains seen, %0d ops of other extents open at the drain",
             cycle, (drains_seen > 1) ? 1 : drains_seen, drain_others_open);
    $display("[%0d] random: %0d forwards at a replayed write", cycle, replay_forwards);
    if (FEATURE_DC && drains_seen < 1) begin
      fail("release of extent 2 never drained");
    end
  endtask

  // Test sequence
  initial begin
    int seed;
    cycle                 = 0;
    errors                = 0;
    txn_count             = 0;
    bg_current            = -1;
    fwd_hold              = 0;
    fwd_room_pct          = 85;
    media_hold            = 1'b0;
    error_line            = -1;
    replay_forwards       = 0;
    birsp_expected        = 0;
    birsp_records         = 0;
    bg_offered_at         = 0;
    fill_deadline         = 0;
    bg_longest_wait       = 0;
    bg_passed             = 0;
    bg_most_passed        = 0;
    bg_media_latency      = 0;
    host_bg_seen          = '0;
    media_latency_max     = 30;
    release_pending       = 1'b0;
    drains_seen           = 0;
    drain_others_open     = 0;
    xbar_home_birsp_valid = '0;
    xbar_home_birsp       = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_outstanding[h] = 0;
      host_next_tag[h]    = 16 * h;
    end
    for (int x = 0; x < int'(MEDIA_EXTENTS); x++) begin
      model_mask[x] = '0;
    end
    for (int e = 0; e < int'(TrackerEntries); e++) begin
      media_busy[e] = 1'b0;
      fwd_busy[e]   = 1'b0;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_tracker: %0d hosts, %0d entries, %0d with eviction entries, firewall %0b, seed %0d",
             NUM_HOSTS, HomeEntries, TrackerEntries, FEATURE_DC, seed);

    // The fill puts one read on each line of extent 1 from line 64 up
    if (64 + HomeEntries > ExtentLines) begin
      $display("ERROR: extent of %0d lines too small for %0d reads", ExtentLines, HomeEntries);
      $display("TEST FAILED");
      $fatal(1, "configuration");
    end

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    // Open extents 1 and 2
    cfg(CFG_ALLOCATE, 1, '1);
    cfg(CFG_ALLOCATE, 2, MaxHosts'(1));
    idle(20);

    if (FILL_ONLY) begin
      test_read_free();
    end else begin
      test_forward_chain();
      test_forward_no_room();
      test_release_bypass();
      test_read_free();
      test_forward_slot();
      test_birsp_drop();
      test_write_error();
      test_background_age();
      test_random(RANDOM_OPS);
      test_background_rare_slots();
    end

    if (FEATURE_DC && err_records != denied_count) begin
      fail($sformatf("%0d error records for %0d denials", err_records, denied_count));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
