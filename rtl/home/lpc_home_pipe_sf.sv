// Home pipeline and snoop filter

module lpc_home_pipe_sf
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 520,
  parameter  int unsigned HOME_ENTRIES    = 69,
  parameter  int unsigned SF_SETS         = 512,
  parameter  int unsigned LINE_W          = 30,
  parameter  bit          FEATURE_DC      = 1'b1,
  parameter  bit          FEATURE_SF      = 1'b1,
  localparam int unsigned EntryW          = $clog2(HOME_ENTRIES),
  localparam int unsigned BiSlotIndexW    = $clog2(BiSlots)
) (
  input logic clk,
  input logic rst_n,

  // Home number
  input logic [MediaW-1:0] top_home_index,

  // Arbiter
  input  logic                       arb_pipe_valid_p0,
  input  home_op_t                   arb_pipe_op_p0,
  input  logic                       arb_pipe_background_p0,
  input  logic                       arb_pipe_new_p0,
  input  logic     [      DataW-1:0] arb_pipe_data_p0,
  input  logic     [      MaskW-1:0] arb_pipe_mask_p0,
  output logic                       pipe_arb_busy,
  output logic                       pipe_arb_hold,
  output logic     [ClaimCountW-1:0] pipe_arb_claims,
  input  bi_id_t                     arb_bi_rsp_id_p0,
  output logic     [     LINE_W-1:0] bi_arb_rsp_line_p0,

  // Firewall bank
  output logic [   LINE_W-1:0] pipe_fw_line_p0,
  input  logic [NUM_HOSTS-1:0] fw_pipe_mask_p1,
  input  logic                 fw_pipe_shared_p1,

  // Tracker
  output logic     [       LINE_W-1:0] pipe_trk_line_p0,
  input  logic                         trk_pipe_hit_p1,
  input  logic     [       EntryW-1:0] trk_pipe_hit_entry_p1,
  input  logic     [       EntryW-1:0] trk_pipe_free_entry_p1,
  output logic                         pipe_trk_alloc_valid_p2,
  output logic     [       EntryW-1:0] pipe_trk_alloc_entry_p2,
  output home_op_t                     pipe_trk_op_p2,
  output logic                         pipe_trk_background_p2,
  output logic                         pipe_trk_denied_p2,
  output logic                         pipe_trk_pred_valid_p2,
  output logic     [       EntryW-1:0] pipe_trk_pred_entry_p2,
  input  logic                         trk_pipe_start_p2,
  output logic                         pipe_trk_replay_valid_p1,
  output logic     [       EntryW-1:0] pipe_trk_replay_entry_p1,
  output logic                         pipe_trk_replay_valid_p2,
  output logic     [       EntryW-1:0] pipe_trk_replay_entry_p2,
  output logic                         pipe_trk_shared_p2,
  output logic                         pipe_trk_evict_p2,
  input  logic                         trk_pipe_replay_sf_done_p2,
  input  logic                         trk_pipe_replay_write_p2,
  input  logic                         trk_pipe_replay_poison_p2,
  input  logic                         trk_pipe_replay_evict_p2,
  input  logic                         trk_pipe_replay_fresh_p2,
  input  logic     [TrackerIndexW-1:0] trk_pipe_replay_wbuf_p2,
  output logic     [ BiSlotIndexW-1:0] bi_trk_done_slot,
  input  logic                         trk_bi_data_free_valid,
  input  logic     [ BiSlotIndexW-1:0] trk_bi_data_free_slot,
  output logic                         pipe_trk_sf_valid_p4,
  output logic     [       EntryW-1:0] pipe_trk_sf_entry_p4,
  output logic                         pipe_trk_sf_go_p4,
  output logic                         pipe_trk_sf_bi_p4,
  output logic                         pipe_trk_sf_park_p4,
  output logic                         pipe_trk_sf_stale_p4,
  output logic                         pipe_trk_sf_handover_p4,
  output logic     [       EntryW-1:0] pipe_trk_hand_entry_p4,
  output logic                         pipe_trk_evict_alloc_p4,
  output logic     [       EntryW-1:0] pipe_trk_evict_entry_p4,
  output logic     [       LINE_W-1:0] pipe_trk_evict_line_p4,
  output logic                         bi_trk_done_valid,
  output logic     [       EntryW-1:0] bi_trk_done_entry,
  output logic                         bi_trk_done_dirty,
  output logic                         bi_trk_done_poison,
  output logic                         bi_trk_done_evict,
  output logic     [       EntryW-1:0] bi_trk_done_hand_entry,
  output logic                         bi_trk_wake_valid,
  output logic     [       EntryW-1:0] bi_trk_wake_entry,
  input  logic                         trk_bi_evict_free_valid,
  input  logic     [ BiSlotIndexW-1:0] trk_bi_evict_free_slot,

  // Media side
  output logic                         pipe_disp_valid,
  output disp_op_t                     pipe_disp,
  output logic                         pipe_wbuf_valid,
  output logic     [TrackerIndexW-1:0] pipe_wbuf_entry,
  output logic     [        DataW-1:0] pipe_wbuf_data,
  output logic     [        MaskW-1:0] pipe_wbuf_mask,

  // BIREQ
  output logic                       home_xbar_bireq_valid,
  output bireq_msg_t                 home_xbar_bireq,
  input  logic       [NUM_HOSTS-1:0] xbar_home_bireq_ready,

  // Error records
  output logic     pipe_ras_err_valid,
  output err_rec_t pipe_ras_err
);

  // Snoop filter
  logic                           pipe_sf_read_p1;
  logic       [       LINE_W-1:0] pipe_sf_line_p1;
  logic                           sf_pipe_stall_p1;
  logic                           pipe_sf_turn_p3;
  sf_op_t                         pipe_sf_op_p3;
  sf_result_t                     sf_pipe_result_p3;

  // BI engine
  logic       [       EntryW-1:0] pipe_bi_entry_p3;
  logic                           pipe_bi_turn_p3;
  logic                           bi_pipe_slot_ok_p3;
  logic                           bi_pipe_evict_ok_p3;
  logic       [ BiSlotIndexW-1:0] bi_pipe_free_slot_p3;
  logic       [ BiSlotIndexW-1:0] bi_pipe_evict_slot_p3;
  logic       [ BiSlotIndexW-1:0] pipe_bi_slot_p3;
  logic       [       LINE_W-1:0] bi_pipe_hand_line_p3;
  logic       [       EntryW-1:0] bi_pipe_hand_entry_p3;
  logic                           pipe_bi_evict_valid_p3;
  logic       [       LINE_W-1:0] pipe_bi_evict_line_p3;
  logic       [       LINE_W-1:0] pipe_bi_evict_hand_line_p3;
  logic       [       EntryW-1:0] pipe_bi_evict_hand_entry_p3;
  logic                           pipe_bi_launch_valid_p3;
  bi_launch_t                     pipe_bi_launch_p3;
  logic                           pipe_bi_wait_valid_p3;
  logic                           pipe_bi_wait_way_p3;
  logic                           pipe_bi_rsp_valid_p2;
  bi_id_t                         pipe_bi_rsp_id_p2;
  logic       [        HostW-1:0] pipe_bi_rsp_host_p2;
  logic       [       LINE_W-1:0] pipe_bi_rsp_line_p2;
  logic                           bi_pipe_rsp_data_p2;
  logic       [TrackerIndexW-1:0] bi_pipe_rsp_wbuf_p2;
  logic                           pipe_bi_rsp_valid_p3;
  bi_id_t                         pipe_bi_rsp_id_p3;
  logic       [        HostW-1:0] pipe_bi_rsp_host_p3;
  logic                           pipe_bi_rsp_dirty_p3;
  logic                           pipe_bi_rsp_poison_p3;
  logic                           bi_pipe_rsp_expected_p3;
  logic                           bi_pipe_rsp_last_p3;
  sf_kind_e                       bi_pipe_rsp_owner_kind_p3;
  logic       [        HostW-1:0] bi_pipe_rsp_owner_host_p3;

  // Pipeline stages
  lpc_home_pipe #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .LINE_W         (LINE_W),
    .FEATURE_DC     (FEATURE_DC),
    .FEATURE_SF     (FEATURE_SF)
  ) u_pipe (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .top_home_index             (top_home_index),
    .arb_pipe_valid_p0          (arb_pipe_valid_p0),
    .arb_pipe_op_p0             (arb_pipe_op_p0),
    .arb_pipe_background_p0     (arb_pipe_background_p0),
    .arb_pipe_new_p0            (arb_pipe_new_p0),
    .arb_pipe_data_p0           (arb_pipe_data_p0),
    .arb_pipe_mask_p0           (arb_pipe_mask_p0),
    .pipe_arb_busy              (pipe_arb_busy),
    .pipe_arb_hold              (pipe_arb_hold),
    .pipe_arb_claims            (pipe_arb_claims),
    .pipe_fw_line_p0            (pipe_fw_line_p0),
    .fw_pipe_mask_p1            (fw_pipe_mask_p1),
    .fw_pipe_shared_p1          (fw_pipe_shared_p1),
    .pipe_trk_line_p0           (pipe_trk_line_p0),
    .trk_pipe_hit_p1            (trk_pipe_hit_p1),
    .trk_pipe_hit_entry_p1      (trk_pipe_hit_entry_p1),
    .trk_pipe_free_entry_p1     (trk_pipe_free_entry_p1),
    .pipe_trk_alloc_valid_p2    (pipe_trk_alloc_valid_p2),
    .pipe_trk_alloc_entry_p2    (pipe_trk_alloc_entry_p2),
    .pipe_trk_op_p2             (pipe_trk_op_p2),
    .pipe_trk_background_p2     (pipe_trk_background_p2),
    .pipe_trk_denied_p2         (pipe_trk_denied_p2),
    .pipe_trk_pred_valid_p2     (pipe_trk_pred_valid_p2),
    .pipe_trk_pred_entry_p2     (pipe_trk_pred_entry_p2),
    .pipe_trk_shared_p2         (pipe_trk_shared_p2),
    .pipe_trk_evict_p2          (pipe_trk_evict_p2),
    .trk_pipe_start_p2          (trk_pipe_start_p2),
    .pipe_trk_replay_valid_p1   (pipe_trk_replay_valid_p1),
    .pipe_trk_replay_entry_p1   (pipe_trk_replay_entry_p1),
    .pipe_trk_replay_valid_p2   (pipe_trk_replay_valid_p2),
    .pipe_trk_replay_entry_p2   (pipe_trk_replay_entry_p2),
    .trk_pipe_replay_sf_done_p2 (trk_pipe_replay_sf_done_p2),
    .trk_pipe_replay_write_p2   (trk_pipe_replay_write_p2),
    .trk_pipe_replay_poison_p2  (trk_pipe_replay_poison_p2),
    .trk_pipe_replay_evict_p2   (trk_pipe_replay_evict_p2),
    .trk_pipe_replay_fresh_p2   (trk_pipe_replay_fresh_p2),
    .trk_pipe_replay_wbuf_p2    (trk_pipe_replay_wbuf_p2),
    .pipe_trk_sf_valid_p4       (pipe_trk_sf_valid_p4),
    .pipe_trk_sf_entry_p4       (pipe_trk_sf_entry_p4),
    .pipe_trk_sf_go_p4          (pipe_trk_sf_go_p4),
    .pipe_trk_sf_bi_p4          (pipe_trk_sf_bi_p4),
    .pipe_trk_sf_park_p4        (pipe_trk_sf_park_p4),
    .pipe_trk_sf_stale_p4       (pipe_trk_sf_stale_p4),
    .pipe_trk_sf_handover_p4    (pipe_trk_sf_handover_p4),
    .pipe_trk_hand_entry_p4     (pipe_trk_hand_entry_p4),
    .pipe_trk_evict_alloc_p4    (pipe_trk_evict_alloc_p4),
    .pipe_trk_evict_entry_p4    (pipe_trk_evict_entry_p4),
    .pipe_trk_evict_line_p4     (pipe_trk_evict_line_p4),
    .pipe_sf_read_p1            (pipe_sf_read_p1),
    .pipe_sf_line_p1            (pipe_sf_line_p1),
    .sf_pipe_stall_p1           (sf_pipe_stall_p1),
    .pipe_sf_turn_p3            (pipe_sf_turn_p3),
    .pipe_sf_op_p3              (pipe_sf_op_p3),
    .sf_pipe_result_p3          (sf_pipe_result_p3),
    .pipe_bi_entry_p3           (pipe_bi_entry_p3),
    .pipe_bi_turn_p3            (pipe_bi_turn_p3),
    .bi_pipe_slot_ok_p3         (bi_pipe_slot_ok_p3),
    .bi_pipe_evict_ok_p3        (bi_pipe_evict_ok_p3),
    .bi_pipe_free_slot_p3       (bi_pipe_free_slot_p3),
    .bi_pipe_evict_slot_p3      (bi_pipe_evict_slot_p3),
    .pipe_bi_slot_p3            (pipe_bi_slot_p3),
    .bi_pipe_hand_line_p3       (bi_pipe_hand_line_p3),
    .bi_pipe_hand_entry_p3      (bi_pipe_hand_entry_p3),
    .pipe_bi_evict_valid_p3     (pipe_bi_evict_valid_p3),
    .pipe_bi_evict_line_p3      (pipe_bi_evict_line_p3),
    .pipe_bi_evict_hand_line_p3 (pipe_bi_evict_hand_line_p3),
    .pipe_bi_evict_hand_entry_p3(pipe_bi_evict_hand_entry_p3),
    .pipe_bi_launch_valid_p3    (pipe_bi_launch_valid_p3),
    .pipe_bi_launch_p3          (pipe_bi_launch_p3),
    .pipe_bi_wait_valid_p3      (pipe_bi_wait_valid_p3),
    .pipe_bi_wait_way_p3        (pipe_bi_wait_way_p3),
    .pipe_bi_rsp_valid_p2       (pipe_bi_rsp_valid_p2),
    .pipe_bi_rsp_id_p2          (pipe_bi_rsp_id_p2),
    .pipe_bi_rsp_host_p2        (pipe_bi_rsp_host_p2),
    .pipe_bi_rsp_line_p2        (pipe_bi_rsp_line_p2),
    .bi_pipe_rsp_data_p2        (bi_pipe_rsp_data_p2),
    .bi_pipe_rsp_wbuf_p2        (bi_pipe_rsp_wbuf_p2),
    .pipe_bi_rsp_valid_p3       (pipe_bi_rsp_valid_p3),
    .pipe_bi_rsp_id_p3          (pipe_bi_rsp_id_p3),
    .pipe_bi_rsp_host_p3        (pipe_bi_rsp_host_p3),
    .pipe_bi_rsp_dirty_p3       (pipe_bi_rsp_dirty_p3),
    .pipe_bi_rsp_poison_p3      (pipe_bi_rsp_poison_p3),
    .bi_pipe_rsp_expected_p3    (bi_pipe_rsp_expected_p3),
    .bi_pipe_rsp_last_p3        (bi_pipe_rsp_last_p3),
    .bi_pipe_rsp_owner_kind_p3  (bi_pipe_rsp_owner_kind_p3),
    .bi_pipe_rsp_owner_host_p3  (bi_pipe_rsp_owner_host_p3),
    .pipe_disp_valid            (pipe_disp_valid),
    .pipe_disp                  (pipe_disp),
    .pipe_wbuf_valid            (pipe_wbuf_valid),
    .pipe_wbuf_entry            (pipe_wbuf_entry),
    .pipe_wbuf_data             (pipe_wbuf_data),
    .pipe_wbuf_mask             (pipe_wbuf_mask),
    .pipe_ras_err_valid         (pipe_ras_err_valid),
    .pipe_ras_err               (pipe_ras_err)
  );

  // Snoop filter and BI engine
  if (FEATURE_SF) begin : g_sf
    // Eviction entries sit above the request entries and never wait for a slot or a way
    localparam int unsigned WaitEntries = HOME_ENTRIES - EvictEntries;

    logic              sf_pipe_ready;
    logic [EntryW-1:0] bi_pipe_rsp_owner_p3;

    // The pipeline waits for the reset walk through the stall of the first set read
    logic              unused_sf;
    assign unused_sf = ^{sf_pipe_ready, bi_pipe_rsp_owner_p3};

    lpc_snoop_filter #(
      .NUM_HOSTS(NUM_HOSTS),
      .SF_SETS  (SF_SETS),
      .LINE_W   (LINE_W)
    ) u_snoop_filter (
      .clk              (clk),
      .rst_n            (rst_n),
      .sf_pipe_ready    (sf_pipe_ready),
      .pipe_sf_read_p1  (pipe_sf_read_p1),
      .pipe_sf_line_p1  (pipe_sf_line_p1),
      .sf_pipe_stall_p1 (sf_pipe_stall_p1),
      .pipe_sf_turn_p3  (pipe_sf_turn_p3),
      .pipe_sf_op_p3    (pipe_sf_op_p3),
      .sf_pipe_result_p3(sf_pipe_result_p3)
    );

    lpc_bi_engine #(
      .NUM_HOSTS   (NUM_HOSTS),
      .LINE_W      (LINE_W),
      .ENTRY_W     (EntryW),
      .WAIT_ENTRIES(WaitEntries),
      .BUF_BASE    (HOME_ENTRIES)
    ) u_bi_engine (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .top_home_index             (top_home_index),
      .pipe_bi_entry_p3           (pipe_bi_entry_p3),
      .pipe_bi_turn_p3            (pipe_bi_turn_p3),
      .bi_pipe_slot_ok_p3         (bi_pipe_slot_ok_p3),
      .bi_pipe_evict_ok_p3        (bi_pipe_evict_ok_p3),
      .bi_pipe_free_slot_p3       (bi_pipe_free_slot_p3),
      .bi_pipe_evict_slot_p3      (bi_pipe_evict_slot_p3),
      .pipe_bi_evict_valid_p3     (pipe_bi_evict_valid_p3),
      .pipe_bi_evict_line_p3      (pipe_bi_evict_line_p3),
      .pipe_bi_evict_hand_line_p3 (pipe_bi_evict_hand_line_p3),
      .pipe_bi_evict_hand_entry_p3(pipe_bi_evict_hand_entry_p3),
      .pipe_bi_launch_valid_p3    (pipe_bi_launch_valid_p3),
      .pipe_bi_launch_p3          (pipe_bi_launch_p3),
      .pipe_bi_wait_valid_p3      (pipe_bi_wait_valid_p3),
      .pipe_bi_wait_way_p3        (pipe_bi_wait_way_p3),
      .home_xbar_bireq_valid      (home_xbar_bireq_valid),
      .home_xbar_bireq            (home_xbar_bireq),
      .xbar_home_bireq_ready      (xbar_home_bireq_ready),
      .arb_bi_rsp_id_p0           (arb_bi_rsp_id_p0),
      .bi_arb_rsp_line_p0         (bi_arb_rsp_line_p0),
      .pipe_bi_rsp_valid_p2       (pipe_bi_rsp_valid_p2),
      .pipe_bi_rsp_id_p2          (pipe_bi_rsp_id_p2),
      .pipe_bi_rsp_host_p2        (pipe_bi_rsp_host_p2),
      .pipe_bi_rsp_line_p2        (pipe_bi_rsp_line_p2),
      .bi_pipe_rsp_data_p2        (bi_pipe_rsp_data_p2),
      .bi_pipe_rsp_wbuf_p2        (bi_pipe_rsp_wbuf_p2),
      .pipe_bi_slot_p3            (pipe_bi_slot_p3),
      .bi_pipe_hand_line_p3       (bi_pipe_hand_line_p3),
      .bi_pipe_hand_entry_p3      (bi_pipe_hand_entry_p3),
      .pipe_bi_rsp_valid_p3       (pipe_bi_rsp_valid_p3),
      .pipe_bi_rsp_id_p3          (pipe_bi_rsp_id_p3),
      .pipe_bi_rsp_host_p3        (pipe_bi_rsp_host_p3),
      .pipe_bi_rsp_dirty_p3       (pipe_bi_rsp_dirty_p3),
      .pipe_bi_rsp_poison_p3      (pipe_bi_rsp_poison_p3),
      .bi_pipe_rsp_expected_p3    (bi_pipe_rsp_expected_p3),
      .bi_pipe_rsp_last_p3        (bi_pipe_rsp_last_p3),
      .bi_pipe_rsp_owner_kind_p3  (bi_pipe_rsp_owner_kind_p3),
      .bi_pipe_rsp_owner_host_p3  (bi_pipe_rsp_owner_host_p3),
      .bi_pipe_rsp_owner_p3       (bi_pipe_rsp_owner_p3),
      .bi_trk_done_valid          (bi_trk_done_valid),
      .bi_trk_done_entry          (bi_trk_done_entry),
      .bi_trk_done_dirty          (bi_trk_done_dirty),
      .bi_trk_done_poison         (bi_trk_done_poison),
      .bi_trk_done_evict          (bi_trk_done_evict),
      .bi_trk_done_hand_entry     (bi_trk_done_hand_entry),
      .bi_trk_done_slot           (bi_trk_done_slot),
      .trk_bi_evict_free_valid    (trk_bi_evict_free_valid),
      .trk_bi_evict_free_slot     (trk_bi_evict_free_slot),
      .trk_bi_data_free_valid     (trk_bi_data_free_valid),
      .trk_bi_data_free_slot      (trk_bi_data_free_slot),
      .bi_trk_wake_valid          (bi_trk_wake_valid),
      .bi_trk_wake_entry          (bi_trk_wake_entry)
    );
  end else begin : g_no_sf
    // Tie off the snoop filter
    // Without it no BIREQ is sent, and every BIRSP is logged as unexpected.
    assign home_xbar_bireq_valid     = 1'b0;
    assign home_xbar_bireq           = '0;
    assign bi_arb_rsp_line_p0        = '0;
    assign sf_pipe_stall_p1          = 1'b0;
    assign sf_pipe_result_p3         = '0;
    assign bi_pipe_slot_ok_p3        = 1'b0;
    assign bi_pipe_evict_ok_p3       = 1'b0;
    assign bi_pipe_free_slot_p3      = '0;
    assign bi_pipe_evict_slot_p3     = '0;
    assign bi_pipe_hand_line_p3      = '0;
    assign bi_pipe_hand_entry_p3     = '0;
    assign bi_pipe_rsp_data_p2       = 1'b0;
    assign bi_pipe_rsp_wbuf_p2       = '0;
    assign bi_pipe_rsp_expected_p3   = 1'b0;
    assign bi_pipe_rsp_last_p3       = 1'b0;
    assign bi_pipe_rsp_owner_kind_p3 = SF_RD_NC;
    assign bi_pipe_rsp_owner_host_p3 = '0;
    assign bi_trk_done_valid         = 1'b0;
    assign bi_trk_done_entry         = '0;
    assign bi_trk_done_dirty         = 1'b0;
    assign bi_trk_done_poison        = 1'b0;
    assign bi_trk_done_evict         = 1'b0;
    assign bi_trk_done_hand_entry    = '0;
    assign bi_trk_done_slot          = '0;
    assign bi_trk_wake_valid         = 1'b0;
    assign bi_trk_wake_entry         = '0;

    logic unused_no_sf;
    assign unused_no_sf = ^{xbar_home_bireq_ready, arb_bi_rsp_id_p0, pipe_sf_read_p1,
                            pipe_sf_line_p1, pipe_sf_turn_p3, pipe_sf_op_p3, pipe_bi_entry_p3,
                            pipe_bi_turn_p3, pipe_bi_slot_p3, pipe_bi_evict_valid_p3,
                            pipe_bi_evict_line_p3, pipe_bi_evict_hand_line_p3,
                            pipe_bi_evict_hand_entry_p3, pipe_bi_launch_valid_p3,
                            pipe_bi_launch_p3, pipe_bi_wait_valid_p3, pipe_bi_wait_way_p3,
                            pipe_bi_rsp_valid_p2, pipe_bi_rsp_id_p2, pipe_bi_rsp_host_p2,
                            pipe_bi_rsp_line_p2, pipe_bi_rsp_valid_p3,
                            pipe_bi_rsp_id_p3, pipe_bi_rsp_host_p3, pipe_bi_rsp_dirty_p3,
                            pipe_bi_rsp_poison_p3, trk_bi_evict_free_valid,
                            trk_bi_evict_free_slot, trk_bi_data_free_valid,
                            trk_bi_data_free_slot, SF_SETS};
  end

endmodule
