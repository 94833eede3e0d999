// Home slice

module lpc_home
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  parameter  int unsigned SF_ENTRIES      = 65536,
  parameter  int unsigned MEDIA_EXTENTS   = 256,
  parameter  int unsigned EXTENT_SHIFT    = 28,
  parameter  int unsigned MEDIA_ID_WIDTH  = 4,
  parameter  int unsigned READ_BUF_SLOTS  = 64,
  parameter  bit          FEATURE_DC      = 1'b1,
  parameter  bit          FEATURE_SF      = 1'b1,
  localparam int unsigned AXI_ADDR_W      = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS)
) (
  input logic clk,
  input logic rst_n,

  // Home number
  input logic [MediaW-1:0] top_home_index,

  // Request and BIRSP FIFO heads
  input  logic       [NUM_HOSTS-1:0] xbar_home_req_valid,
  input  dec_req_t   [NUM_HOSTS-1:0] xbar_home_req,
  output logic       [NUM_HOSTS-1:0] home_xbar_req_pop,
  input  logic       [NUM_HOSTS-1:0] xbar_home_birsp_valid,
  input  birsp_msg_t [NUM_HOSTS-1:0] xbar_home_birsp,
  output logic       [NUM_HOSTS-1:0] home_xbar_birsp_pop,

  // Responses and BIREQ
  output logic                       home_xbar_ndr_valid,
  output ndr_msg_t                   home_xbar_ndr,
  input  logic       [NUM_HOSTS-1:0] xbar_home_ndr_ready,
  output logic                       home_xbar_drs_valid,
  output drs_msg_t                   home_xbar_drs,
  input  logic       [NUM_HOSTS-1:0] xbar_home_drs_ready,
  output logic                       home_xbar_bireq_valid,
  output bireq_msg_t                 home_xbar_bireq,
  input  logic       [NUM_HOSTS-1:0] xbar_home_bireq_ready,

  // Capacity interface
  input  logic                       cap_home_cfg_valid,
  input  cfg_op_t                    cap_home_cfg,
  output logic                       home_cap_cfg_ready,
  output logic                       home_cap_drain_valid,
  output logic    [ExtentIndexW-1:0] home_cap_drain_extent,

  // Sanitize and scrub
  input  logic     san_home_bg_valid,
  input  bg_op_t   san_home_bg,
  output logic     home_san_bg_ready,
  output logic     home_san_done_valid,
  output bg_done_t home_san_done,

  // Registers and RAS
  input  qos_host_cfg_t  [       NUM_HOSTS-1:0] regs_home_qos,
  input  qos_level_cfg_t                        regs_home_level,
  output logic                                  home_ras_drop,
  output logic           [HomeErrProducers-1:0] home_ras_err_valid,
  output err_rec_t       [HomeErrProducers-1:0] home_ras_err,
  output logic                                  home_regs_corrected,

  // Media AW
  output logic                      media_awvalid,
  input  logic                      media_awready,
  output logic [MEDIA_ID_WIDTH-1:0] media_awid,
  output logic [    AXI_ADDR_W-1:0] media_awaddr,
  output logic [       AxiLenW-1:0] media_awlen,
  output logic [      AxiSizeW-1:0] media_awsize,
  output logic [     AxiBurstW-1:0] media_awburst,

  // Media W
  output logic             media_wvalid,
  input  logic             media_wready,
  output logic [DataW-1:0] media_wdata,
  output logic [MaskW-1:0] media_wstrb,
  output logic             media_wlast,
  output logic             media_wuser,

  // Media B
  input  logic                      media_bvalid,
  output logic                      media_bready,
  input  logic [MEDIA_ID_WIDTH-1:0] media_bid,
  input  logic [      AxiRespW-1:0] media_bresp,

  // Media AR
  output logic                      media_arvalid,
  input  logic                      media_arready,
  output logic [MEDIA_ID_WIDTH-1:0] media_arid,
  output logic [    AXI_ADDR_W-1:0] media_araddr,
  output logic [       AxiLenW-1:0] media_arlen,
  output logic [      AxiSizeW-1:0] media_arsize,
  output logic [     AxiBurstW-1:0] media_arburst,

  // Media R
  input  logic                      media_rvalid,
  output logic                      media_rready,
  input  logic [MEDIA_ID_WIDTH-1:0] media_rid,
  input  logic [         DataW-1:0] media_rdata,
  input  logic [      AxiRespW-1:0] media_rresp,
  input  logic                      media_rlast,
  input  logic [    MediaUserW-1:0] media_ruser
);

  localparam int unsigned HostEntries = home_entries(TRACKER_ENTRIES, NUM_MEDIA);
  localparam int unsigned ReqEntries = HostEntries + BgEntries;

  // Size the pipeline units for every request entry, background included
  localparam int unsigned UnitTrackerEntries = ReqEntries * NUM_MEDIA;
  localparam int unsigned HomeEntries = ReqEntries + (FEATURE_SF ? EvictEntries : 0);
  localparam int unsigned EntryW = $clog2(HomeEntries);
  localparam int unsigned BufEntries = HomeEntries + (FEATURE_SF ? BiReqSlots : 0);
  localparam int unsigned BiSlotIndexW = $clog2(BiSlots);
  localparam int unsigned SfSetsRaw = SF_ENTRIES / NUM_MEDIA / SfWays;
  localparam int unsigned SfSets = 1 << ($clog2(SfSetsRaw + 1) - 1);
  localparam int unsigned CountW = $clog2(HomeEntries + 1);
  localparam int unsigned LineW = AXI_ADDR_W - LineOffsetW;
  localparam int unsigned LevelCountW = $clog2(ReqEntries + 1);

  // Arbiter to pipeline
  logic                         arb_pipe_valid_p0;
  home_op_t                     arb_pipe_op_p0;
  logic                         arb_pipe_background_p0;
  logic                         arb_pipe_new_p0;
  logic     [        DataW-1:0] arb_pipe_data_p0;
  logic     [        MaskW-1:0] arb_pipe_mask_p0;
  logic                         pipe_arb_busy;
  logic                         pipe_arb_hold;
  logic     [  ClaimCountW-1:0] pipe_arb_claims;
  bi_id_t                       arb_bi_rsp_id_p0;
  logic     [        LineW-1:0] bi_arb_rsp_line_p0;
  logic                         arb_fw_cfg_valid;
  cfg_op_t                      arb_fw_cfg;
  logic                         fw_arb_cfg_ready;

  // Pipeline, firewall and tracker
  logic     [        LineW-1:0] pipe_fw_line_p0;
  logic     [    NUM_HOSTS-1:0] fw_pipe_mask_p1;
  logic                         fw_pipe_shared_p1;
  logic     [        LineW-1:0] pipe_trk_line_p0;
  logic                         trk_pipe_hit_p1;
  logic     [       EntryW-1:0] trk_pipe_hit_entry_p1;
  logic     [       EntryW-1:0] trk_pipe_free_entry_p1;
  logic     [       CountW-1:0] trk_arb_free_count;
  logic                         pipe_trk_alloc_valid_p2;
  logic     [       EntryW-1:0] pipe_trk_alloc_entry_p2;
  home_op_t                     pipe_trk_op_p2;
  logic                         pipe_trk_background_p2;
  logic                         pipe_trk_denied_p2;
  logic                         pipe_trk_pred_valid_p2;
  logic     [       EntryW-1:0] pipe_trk_pred_entry_p2;
  logic                         trk_pipe_start_p2;
  logic                         pipe_trk_replay_valid_p1;
  logic     [       EntryW-1:0] pipe_trk_replay_entry_p1;
  logic                         pipe_trk_replay_valid_p2;
  logic     [       EntryW-1:0] pipe_trk_replay_entry_p2;
  logic                         pipe_trk_shared_p2;
  logic                         pipe_trk_evict_p2;
  logic                         trk_pipe_replay_sf_done_p2;
  logic                         trk_pipe_replay_write_p2;
  logic                         trk_pipe_replay_poison_p2;
  logic                         trk_pipe_replay_evict_p2;
  logic                         trk_pipe_replay_fresh_p2;
  logic     [TrackerIndexW-1:0] trk_pipe_replay_wbuf_p2;
  logic     [ BiSlotIndexW-1:0] bi_trk_done_slot;
  logic                         trk_bi_data_free_valid;
  logic     [ BiSlotIndexW-1:0] trk_bi_data_free_slot;
  logic                         pipe_trk_sf_valid_p4;
  logic     [       EntryW-1:0] pipe_trk_sf_entry_p4;
  logic                         pipe_trk_sf_go_p4;
  logic                         pipe_trk_sf_bi_p4;
  logic                         pipe_trk_sf_park_p4;
  logic                         pipe_trk_sf_stale_p4;
  logic                         pipe_trk_sf_handover_p4;
  logic     [       EntryW-1:0] pipe_trk_hand_entry_p4;
  logic                         pipe_trk_evict_alloc_p4;
  logic     [       EntryW-1:0] pipe_trk_evict_entry_p4;
  logic     [        LineW-1:0] pipe_trk_evict_line_p4;

  // BI engine and tracker
  logic                         bi_trk_done_valid;
  logic     [       EntryW-1:0] bi_trk_done_entry;
  logic                         bi_trk_done_dirty;
  logic                         bi_trk_done_poison;
  logic                         bi_trk_done_evict;
  logic     [       EntryW-1:0] bi_trk_done_hand_entry;
  logic                         bi_trk_wake_valid;
  logic     [       EntryW-1:0] bi_trk_wake_entry;
  logic                         trk_bi_evict_free_valid;
  logic     [ BiSlotIndexW-1:0] trk_bi_evict_free_slot;
  logic                         trk_arb_replay_valid;
  home_op_t                     trk_arb_replay;
  logic                         trk_arb_replay_background;
  logic                         arb_trk_replay_pop;
  logic     [  HomeEntries-1:0] trk_fw_busy;
  logic     [  HomeEntries-1:0] trk_fw_freed;

  // Media side
  logic                         pipe_disp_valid;
  disp_op_t                     pipe_disp;
  logic                         pipe_wbuf_valid;
  logic     [TrackerIndexW-1:0] pipe_wbuf_entry;
  logic     [        DataW-1:0] pipe_wbuf_data;
  logic     [        MaskW-1:0] pipe_wbuf_mask;
  logic                         trk_fwd_valid;
  fwd_op_t                      trk_fwd;
  logic     [    NUM_HOSTS-1:0] buf_trk_fwd_room;
  logic                         buf_trk_fwd_done_valid;
  logic     [TrackerIndexW-1:0] buf_trk_fwd_done_entry;
  logic                         disp_trk_rd_done_valid;
  logic     [TrackerIndexW-1:0] disp_trk_rd_done_entry;
  logic                         disp_trk_wr_done_valid;
  logic     [TrackerIndexW-1:0] disp_trk_wr_done_entry;
  logic                         disp_trk_wr_done_error;
  logic                         pipe_rsp_ndr_valid;
  ndr_msg_t                     pipe_rsp_ndr;
  logic     [    NUM_HOSTS-1:0] rsp_pipe_ndr_ready;
  logic                         pipe_rsp_drs_valid;
  drs_msg_t                     pipe_rsp_drs;
  logic     [    NUM_HOSTS-1:0] rsp_pipe_drs_ready;

  // Quotas
  logic     [    NUM_HOSTS-1:0] quota_arb_full;
  logic     [    NUM_HOSTS-1:0] rquota_arb_full;
  logic                         quota_arb_bg_full;
  logic     [    NUM_HOSTS-1:0] buf_rquota_fill_free;
  logic     [    NUM_HOSTS-1:0] buf_rquota_read_free;

  // Source arbiter
  lpc_home_arb #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(UnitTrackerEntries),
    .LINE_W         (LineW),
    .FEATURE_SF     (FEATURE_SF)
  ) u_arb (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .xbar_home_req_valid      (xbar_home_req_valid),
    .xbar_home_req            (xbar_home_req),
    .home_xbar_req_pop        (home_xbar_req_pop),
    .quota_arb_full           (quota_arb_full),
    .rquota_arb_full          (rquota_arb_full),
    .quota_arb_bg_full        (quota_arb_bg_full),
    .xbar_home_birsp_valid    (xbar_home_birsp_valid),
    .xbar_home_birsp          (xbar_home_birsp),
    .home_xbar_birsp_pop      (home_xbar_birsp_pop),
    .arb_bi_rsp_id_p0         (arb_bi_rsp_id_p0),
    .bi_arb_rsp_line_p0       (bi_arb_rsp_line_p0),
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

  // Pipeline, snoop filter and BI engine
  lpc_home_pipe_sf #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(UnitTrackerEntries),
    .HOME_ENTRIES   (HomeEntries),
    .SF_SETS        (SfSets),
    .LINE_W         (LineW),
    .FEATURE_DC     (FEATURE_DC),
    .FEATURE_SF     (FEATURE_SF)
  ) u_pipe_sf (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .top_home_index            (top_home_index),
    .arb_pipe_valid_p0         (arb_pipe_valid_p0),
    .arb_pipe_op_p0            (arb_pipe_op_p0),
    .arb_pipe_background_p0    (arb_pipe_background_p0),
    .arb_pipe_new_p0           (arb_pipe_new_p0),
    .arb_pipe_data_p0          (arb_pipe_data_p0),
    .arb_pipe_mask_p0          (arb_pipe_mask_p0),
    .pipe_arb_busy             (pipe_arb_busy),
    .pipe_arb_hold             (pipe_arb_hold),
    .pipe_arb_claims           (pipe_arb_claims),
    .arb_bi_rsp_id_p0          (arb_bi_rsp_id_p0),
    .bi_arb_rsp_line_p0        (bi_arb_rsp_line_p0),
    .pipe_fw_line_p0           (pipe_fw_line_p0),
    .fw_pipe_mask_p1           (fw_pipe_mask_p1),
    .fw_pipe_shared_p1         (fw_pipe_shared_p1),
    .pipe_trk_line_p0          (pipe_trk_line_p0),
    .trk_pipe_hit_p1           (trk_pipe_hit_p1),
    .trk_pipe_hit_entry_p1     (trk_pipe_hit_entry_p1),
    .trk_pipe_free_entry_p1    (trk_pipe_free_entry_p1),
    .pipe_trk_alloc_valid_p2   (pipe_trk_alloc_valid_p2),
    .pipe_trk_alloc_entry_p2   (pipe_trk_alloc_entry_p2),
    .pipe_trk_op_p2            (pipe_trk_op_p2),
    .pipe_trk_background_p2    (pipe_trk_background_p2),
    .pipe_trk_denied_p2        (pipe_trk_denied_p2),
    .pipe_trk_pred_valid_p2    (pipe_trk_pred_valid_p2),
    .pipe_trk_pred_entry_p2    (pipe_trk_pred_entry_p2),
    .trk_pipe_start_p2         (trk_pipe_start_p2),
    .pipe_trk_replay_valid_p1  (pipe_trk_replay_valid_p1),
    .pipe_trk_replay_entry_p1  (pipe_trk_replay_entry_p1),
    .pipe_trk_replay_valid_p2  (pipe_trk_replay_valid_p2),
    .pipe_trk_replay_entry_p2  (pipe_trk_replay_entry_p2),
    .pipe_trk_shared_p2        (pipe_trk_shared_p2),
    .pipe_trk_evict_p2         (pipe_trk_evict_p2),
    .trk_pipe_replay_sf_done_p2(trk_pipe_replay_sf_done_p2),
    .trk_pipe_replay_write_p2  (trk_pipe_replay_write_p2),
    .trk_pipe_replay_poison_p2 (trk_pipe_replay_poison_p2),
    .trk_pipe_replay_evict_p2  (trk_pipe_replay_evict_p2),
    .trk_pipe_replay_fresh_p2  (trk_pipe_replay_fresh_p2),
    .trk_pipe_replay_wbuf_p2   (trk_pipe_replay_wbuf_p2),
    .bi_trk_done_slot          (bi_trk_done_slot),
    .trk_bi_data_free_valid    (trk_bi_data_free_valid),
    .trk_bi_data_free_slot     (trk_bi_data_free_slot),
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
    .bi_trk_wake_valid         (bi_trk_wake_valid),
    .bi_trk_wake_entry         (bi_trk_wake_entry),
    .trk_bi_evict_free_valid   (trk_bi_evict_free_valid),
    .trk_bi_evict_free_slot    (trk_bi_evict_free_slot),
    .pipe_disp_valid           (pipe_disp_valid),
    .pipe_disp                 (pipe_disp),
    .pipe_wbuf_valid           (pipe_wbuf_valid),
    .pipe_wbuf_entry           (pipe_wbuf_entry),
    .pipe_wbuf_data            (pipe_wbuf_data),
    .pipe_wbuf_mask            (pipe_wbuf_mask),
    .home_xbar_bireq_valid     (home_xbar_bireq_valid),
    .home_xbar_bireq           (home_xbar_bireq),
    .xbar_home_bireq_ready     (xbar_home_bireq_ready),
    .pipe_ras_err_valid        (home_ras_err_valid[0]),
    .pipe_ras_err              (home_ras_err[0])
  );

  // Lines of the tracker entries, for the release snapshot
  logic [HomeEntries-1:0][LineW-1:0] trk_fw_line;

  // Firewall bank
  lpc_firewall #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(UnitTrackerEntries),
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
    .trk_fw_busy          (trk_fw_busy[ReqEntries-1:0]),
    .trk_fw_freed         (trk_fw_freed[ReqEntries-1:0]),
    .trk_fw_line          (trk_fw_line[ReqEntries-1:0]),
    .home_cap_drain_valid (home_cap_drain_valid),
    .home_cap_drain_extent(home_cap_drain_extent)
  );

  // Tracker
  lpc_tracker #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(UnitTrackerEntries),
    .LINE_W         (LineW),
    .FEATURE_SF     (FEATURE_SF)
  ) u_tracker (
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
    .pipe_trk_replay_valid_p1  (pipe_trk_replay_valid_p1),
    .pipe_trk_replay_entry_p1  (pipe_trk_replay_entry_p1),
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

  // Media side and responses
  lpc_home_media #(
    .NUM_HOSTS     (NUM_HOSTS),
    .HOST_ENTRIES  (HostEntries),
    .BUF_ENTRIES   (BufEntries),
    .MEDIA_EXTENTS (MEDIA_EXTENTS),
    .EXTENT_SHIFT  (EXTENT_SHIFT),
    .MEDIA_ID_WIDTH(MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS(READ_BUF_SLOTS)
  ) u_media (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .top_home_index        (top_home_index),
    .pipe_disp_valid       (pipe_disp_valid),
    .pipe_disp             (pipe_disp),
    .pipe_wbuf_valid       (pipe_wbuf_valid),
    .pipe_wbuf_entry       (pipe_wbuf_entry),
    .pipe_wbuf_data        (pipe_wbuf_data),
    .pipe_wbuf_mask        (pipe_wbuf_mask),
    .trk_fwd_valid         (trk_fwd_valid),
    .trk_fwd               (trk_fwd),
    .buf_trk_fwd_room      (buf_trk_fwd_room),
    .buf_trk_fwd_done_valid(buf_trk_fwd_done_valid),
    .buf_trk_fwd_done_entry(buf_trk_fwd_done_entry),
    .disp_trk_rd_done_valid(disp_trk_rd_done_valid),
    .disp_trk_rd_done_entry(disp_trk_rd_done_entry),
    .disp_trk_wr_done_valid(disp_trk_wr_done_valid),
    .disp_trk_wr_done_entry(disp_trk_wr_done_entry),
    .disp_trk_wr_done_error(disp_trk_wr_done_error),
    .trk_level_free_count  (LevelCountW'(trk_arb_free_count)),
    .pipe_rsp_ndr_valid    (pipe_rsp_ndr_valid),
    .pipe_rsp_ndr          (pipe_rsp_ndr),
    .rsp_pipe_ndr_ready    (rsp_pipe_ndr_ready),
    .pipe_rsp_drs_valid    (pipe_rsp_drs_valid),
    .pipe_rsp_drs          (pipe_rsp_drs),
    .rsp_pipe_drs_ready    (rsp_pipe_drs_ready),
    .home_xbar_ndr_valid   (home_xbar_ndr_valid),
    .home_xbar_ndr         (home_xbar_ndr),
    .xbar_home_ndr_ready   (xbar_home_ndr_ready),
    .home_xbar_drs_valid   (home_xbar_drs_valid),
    .home_xbar_drs         (home_xbar_drs),
    .xbar_home_drs_ready   (xbar_home_drs_ready),
    .buf_rquota_fill_free  (buf_rquota_fill_free),
    .buf_rquota_read_free  (buf_rquota_read_free),
    .regs_home_qos         (regs_home_qos),
    .regs_home_level       (regs_home_level),
    .disp_ras_err_valid    (home_ras_err_valid[1]),
    .disp_ras_err          (home_ras_err[1]),
    .home_ras_drop         (home_ras_drop),
    .home_regs_corrected   (home_regs_corrected),
    .media_awvalid         (media_awvalid),
    .media_awready         (media_awready),
    .media_awid            (media_awid),
    .media_awaddr          (media_awaddr),
    .media_awlen           (media_awlen),
    .media_awsize          (media_awsize),
    .media_awburst         (media_awburst),
    .media_wvalid          (media_wvalid),
    .media_wready          (media_wready),
    .media_wdata           (media_wdata),
    .media_wstrb           (media_wstrb),
    .media_wlast           (media_wlast),
    .media_wuser           (media_wuser),
    .media_bvalid          (media_bvalid),
    .media_bready          (media_bready),
    .media_bid             (media_bid),
    .media_bresp           (media_bresp),
    .media_arvalid         (media_arvalid),
    .media_arready         (media_arready),
    .media_arid            (media_arid),
    .media_araddr          (media_araddr),
    .media_arlen           (media_arlen),
    .media_arsize          (media_arsize),
    .media_arburst         (media_arburst),
    .media_rvalid          (media_rvalid),
    .media_rready          (media_rready),
    .media_rid             (media_rid),
    .media_rdata           (media_rdata),
    .media_rresp           (media_rresp),
    .media_rlast           (media_rlast),
    .media_ruser           (media_ruser)
  );

  // Tracker quotas
  lpc_home_quota #(
    .NUM_HOSTS   (NUM_HOSTS),
    .HOME_ENTRIES(HomeEntries),
    .REQ_ENTRIES (ReqEntries),
    .BG_ENTRIES  (BgEntries)
  ) u_quota (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .regs_home_qos              (regs_home_qos),
    .arb_quota_take             (home_xbar_req_pop),
    .arb_quota_bg_take          (home_san_bg_ready),
    .pipe_quota_alloc_valid     (pipe_trk_alloc_valid_p2),
    .pipe_quota_alloc_entry     (pipe_trk_alloc_entry_p2),
    .pipe_quota_alloc_source    (pipe_trk_op_p2.source),
    .pipe_quota_alloc_background(pipe_trk_background_p2),
    .pipe_quota_alloc_host      (pipe_trk_op_p2.host),
    .trk_quota_freed            (trk_fw_freed),
    .quota_arb_full             (quota_arb_full),
    .quota_arb_bg_full          (quota_arb_bg_full)
  );

  // Read-buffer quotas, taken when the home takes a read
  opcode_e [NUM_HOSTS-1:0] xbar_rquota_opcode;
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_rquota
    assign xbar_rquota_opcode[h] = xbar_home_req[h].opcode;
  end

  lpc_home_rbuf_quota #(
    .NUM_HOSTS     (NUM_HOSTS),
    .READ_BUF_SLOTS(READ_BUF_SLOTS)
  ) u_rbuf_quota (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_home_qos       (regs_home_qos),
    .arb_rquota_pop      (home_xbar_req_pop),
    .xbar_rquota_opcode  (xbar_rquota_opcode),
    .buf_rquota_fill_free(buf_rquota_fill_free),
    .buf_rquota_read_free(buf_rquota_read_free),
    .trk_rquota_drs_valid(pipe_rsp_drs_valid),
    .trk_rquota_drs_host (pipe_rsp_drs.host),
    .rquota_arb_full     (rquota_arb_full)
  );

  // Eviction entries never join a release snapshot
  if (FEATURE_SF) begin : g_evict_fw
    logic unused_evict_fw;
    assign unused_evict_fw = ^{trk_fw_busy[HomeEntries-1:ReqEntries],
                               trk_fw_freed[HomeEntries-1:ReqEntries],
                               trk_fw_line[HomeEntries-1:ReqEntries]};
  end

endmodule
