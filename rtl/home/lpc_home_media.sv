// Home media side

module lpc_home_media
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned HOST_ENTRIES   = 64,
  parameter  int unsigned BUF_ENTRIES    = 77,
  parameter  int unsigned MEDIA_EXTENTS  = 256,
  parameter  int unsigned EXTENT_SHIFT   = 28,
  parameter  int unsigned MEDIA_ID_WIDTH = 4,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  localparam int unsigned AXI_ADDR_W     = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS),
  localparam int unsigned LevelCountW    = $clog2(HOST_ENTRIES + BgEntries + 1)
) (
  input logic clk,
  input logic rst_n,

  // Home number
  input logic [MediaW-1:0] top_home_index,

  // Pipeline and tracker
  input  logic                         pipe_disp_valid,
  input  disp_op_t                     pipe_disp,
  input  logic                         pipe_wbuf_valid,
  input  logic     [TrackerIndexW-1:0] pipe_wbuf_entry,
  input  logic     [        DataW-1:0] pipe_wbuf_data,
  input  logic     [        MaskW-1:0] pipe_wbuf_mask,
  input  logic                         trk_fwd_valid,
  input  fwd_op_t                      trk_fwd,
  output logic     [    NUM_HOSTS-1:0] buf_trk_fwd_room,
  output logic                         buf_trk_fwd_done_valid,
  output logic     [TrackerIndexW-1:0] buf_trk_fwd_done_entry,
  output logic                         disp_trk_rd_done_valid,
  output logic     [TrackerIndexW-1:0] disp_trk_rd_done_entry,
  output logic                         disp_trk_wr_done_valid,
  output logic     [TrackerIndexW-1:0] disp_trk_wr_done_entry,
  output logic                         disp_trk_wr_done_error,
  input  logic     [  LevelCountW-1:0] trk_level_free_count,

  // Responses
  input  logic                     pipe_rsp_ndr_valid,
  input  ndr_msg_t                 pipe_rsp_ndr,
  output logic     [NUM_HOSTS-1:0] rsp_pipe_ndr_ready,
  input  logic                     pipe_rsp_drs_valid,
  input  drs_msg_t                 pipe_rsp_drs,
  output logic     [NUM_HOSTS-1:0] rsp_pipe_drs_ready,
  output logic                     home_xbar_ndr_valid,
  output ndr_msg_t                 home_xbar_ndr,
  input  logic     [NUM_HOSTS-1:0] xbar_home_ndr_ready,
  output logic                     home_xbar_drs_valid,
  output drs_msg_t                 home_xbar_drs,
  input  logic     [NUM_HOSTS-1:0] xbar_home_drs_ready,

  // Slots given back
  output logic [NUM_HOSTS-1:0] buf_rquota_fill_free,
  output logic [NUM_HOSTS-1:0] buf_rquota_read_free,

  // Registers and RAS
  input  qos_host_cfg_t  [NUM_HOSTS-1:0] regs_home_qos,
  input  qos_level_cfg_t                 regs_home_level,
  output logic                           disp_ras_err_valid,
  output err_rec_t                       disp_ras_err,
  output logic                           home_ras_drop,
  output logic                           home_regs_corrected,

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

  localparam int unsigned SlotW = $clog2(READ_BUF_SLOTS);
  localparam int unsigned DispCountW = $clog2(BUF_ENTRIES + 1);

  // Dispatch and data buffers
  logic                                  buf_disp_r_hold;
  logic                                  disp_buf_wread_valid;
  logic [TrackerIndexW-1:0]              disp_buf_wread_entry;
  logic [        DataW-1:0]              buf_disp_wread_data;
  logic [        MaskW-1:0]              buf_disp_wread_mask;
  logic                                  buf_disp_slot_valid;
  logic [        SlotW-1:0]              buf_disp_slot;
  logic                                  disp_buf_slot_take;
  logic [        HostW-1:0]              disp_buf_slot_host;
  logic [         TagW-1:0]              disp_buf_slot_tag;
  logic                                  disp_buf_rdata_valid;
  logic [        SlotW-1:0]              disp_buf_rdata_slot;
  logic [        DataW-1:0]              disp_buf_rdata;
  logic                                  disp_buf_rdata_poison;
  logic [   DispCountW-1:0]              disp_level_queued;
  logic [        LoadW-1:0]              level_rsp_load;
  logic                                  buf_rsp_fill_valid;
  logic [        SlotW-1:0]              buf_rsp_fill_slot;
  logic [        HostW-1:0]              buf_rsp_fill_host;
  logic [         TagW-1:0]              buf_rsp_fill_tag;
  logic                                  buf_rsp_fill_poison;
  logic [        DataW-1:0]              buf_rsp_fill_data;
  logic                                  rsp_buf_fill_bypass;
  logic                                  rsp_buf_rread_valid;
  logic [        SlotW-1:0]              rsp_buf_rread_slot;
  logic [        DataW-1:0]              buf_rsp_rread_data;
  logic [         TagW-1:0]              buf_rsp_rread_tag;
  logic                                  buf_rsp_rread_poison;

  // Split dispatch weights
  logic [    NUM_HOSTS-1:0][WeightW-1:0] regs_home_weight;
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_weight
    assign regs_home_weight[h] = regs_home_qos[h].weight;
  end

  // Media dispatch
  lpc_media_dispatch #(
    .NUM_HOSTS     (NUM_HOSTS),
    .HOME_ENTRIES  (BUF_ENTRIES),
    .MEDIA_ID_WIDTH(MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS(READ_BUF_SLOTS),
    .EXTENT_SHIFT  (EXTENT_SHIFT),
    .MEDIA_EXTENTS (MEDIA_EXTENTS)
  ) u_dispatch (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .top_home_index        (top_home_index),
    .pipe_disp_valid       (pipe_disp_valid),
    .pipe_disp             (pipe_disp),
    .regs_home_weight      (regs_home_weight),
    .disp_trk_rd_done_valid(disp_trk_rd_done_valid),
    .disp_trk_rd_done_entry(disp_trk_rd_done_entry),
    .disp_trk_wr_done_valid(disp_trk_wr_done_valid),
    .disp_trk_wr_done_entry(disp_trk_wr_done_entry),
    .disp_trk_wr_done_error(disp_trk_wr_done_error),
    .disp_buf_wread_valid  (disp_buf_wread_valid),
    .disp_buf_wread_entry  (disp_buf_wread_entry),
    .buf_disp_wread_data   (buf_disp_wread_data),
    .buf_disp_wread_mask   (buf_disp_wread_mask),
    .buf_disp_slot_valid   (buf_disp_slot_valid),
    .buf_disp_slot         (buf_disp_slot),
    .disp_buf_slot_take    (disp_buf_slot_take),
    .disp_buf_slot_host    (disp_buf_slot_host),
    .disp_buf_slot_tag     (disp_buf_slot_tag),
    .buf_disp_r_hold       (buf_disp_r_hold),
    .disp_buf_rdata_valid  (disp_buf_rdata_valid),
    .disp_buf_rdata_slot   (disp_buf_rdata_slot),
    .disp_buf_rdata        (disp_buf_rdata),
    .disp_buf_rdata_poison (disp_buf_rdata_poison),
    .disp_level_queued     (disp_level_queued),
    .disp_ras_err_valid    (disp_ras_err_valid),
    .disp_ras_err          (disp_ras_err),
    .disp_ras_drop         (home_ras_drop),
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

  // Data buffers
  lpc_data_buf #(
    .NUM_HOSTS     (NUM_HOSTS),
    .HOME_ENTRIES  (BUF_ENTRIES),
    .READ_BUF_SLOTS(READ_BUF_SLOTS)
  ) u_data_buf (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pipe_wbuf_valid       (pipe_wbuf_valid),
    .pipe_wbuf_entry       (pipe_wbuf_entry),
    .pipe_wbuf_data        (pipe_wbuf_data),
    .pipe_wbuf_mask        (pipe_wbuf_mask),
    .disp_buf_wread_valid  (disp_buf_wread_valid),
    .disp_buf_wread_entry  (disp_buf_wread_entry),
    .buf_disp_wread_data   (buf_disp_wread_data),
    .buf_disp_wread_mask   (buf_disp_wread_mask),
    .trk_fwd_valid         (trk_fwd_valid),
    .trk_fwd               (trk_fwd),
    .buf_trk_fwd_room      (buf_trk_fwd_room),
    .buf_trk_fwd_done_valid(buf_trk_fwd_done_valid),
    .buf_trk_fwd_done_entry(buf_trk_fwd_done_entry),
    .buf_disp_slot_valid   (buf_disp_slot_valid),
    .buf_disp_slot         (buf_disp_slot),
    .disp_buf_slot_take    (disp_buf_slot_take),
    .disp_buf_slot_host    (disp_buf_slot_host),
    .disp_buf_slot_tag     (disp_buf_slot_tag),
    .buf_rquota_fill_free  (buf_rquota_fill_free),
    .buf_rquota_read_free  (buf_rquota_read_free),
    .buf_disp_r_hold       (buf_disp_r_hold),
    .disp_buf_rdata_valid  (disp_buf_rdata_valid),
    .disp_buf_rdata_slot   (disp_buf_rdata_slot),
    .disp_buf_rdata        (disp_buf_rdata),
    .disp_buf_rdata_poison (disp_buf_rdata_poison),
    .buf_rsp_fill_valid    (buf_rsp_fill_valid),
    .buf_rsp_fill_slot     (buf_rsp_fill_slot),
    .buf_rsp_fill_host     (buf_rsp_fill_host),
    .buf_rsp_fill_tag      (buf_rsp_fill_tag),
    .buf_rsp_fill_poison   (buf_rsp_fill_poison),
    .buf_rsp_fill_data     (buf_rsp_fill_data),
    .rsp_buf_fill_bypass   (rsp_buf_fill_bypass),
    .rsp_buf_rread_valid   (rsp_buf_rread_valid),
    .rsp_buf_rread_slot    (rsp_buf_rread_slot),
    .buf_rsp_rread_data    (buf_rsp_rread_data),
    .buf_rsp_rread_tag     (buf_rsp_rread_tag),
    .buf_rsp_rread_poison  (buf_rsp_rread_poison)
  );

  // Response stage
  lpc_home_rsp #(
    .NUM_HOSTS     (NUM_HOSTS),
    .READ_BUF_SLOTS(READ_BUF_SLOTS)
  ) u_rsp (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pipe_rsp_ndr_valid  (pipe_rsp_ndr_valid),
    .pipe_rsp_ndr        (pipe_rsp_ndr),
    .rsp_pipe_ndr_ready  (rsp_pipe_ndr_ready),
    .pipe_rsp_drs_valid  (pipe_rsp_drs_valid),
    .pipe_rsp_drs        (pipe_rsp_drs),
    .rsp_pipe_drs_ready  (rsp_pipe_drs_ready),
    .buf_rsp_fill_valid  (buf_rsp_fill_valid),
    .buf_rsp_fill_slot   (buf_rsp_fill_slot),
    .buf_rsp_fill_host   (buf_rsp_fill_host),
    .buf_rsp_fill_tag    (buf_rsp_fill_tag),
    .buf_rsp_fill_poison (buf_rsp_fill_poison),
    .buf_rsp_fill_data   (buf_rsp_fill_data),
    .rsp_buf_fill_bypass (rsp_buf_fill_bypass),
    .rsp_buf_rread_valid (rsp_buf_rread_valid),
    .rsp_buf_rread_slot  (rsp_buf_rread_slot),
    .buf_rsp_rread_data  (buf_rsp_rread_data),
    .buf_rsp_rread_tag   (buf_rsp_rread_tag),
    .buf_rsp_rread_poison(buf_rsp_rread_poison),
    .level_rsp_load      (level_rsp_load),
    .home_xbar_ndr_valid (home_xbar_ndr_valid),
    .home_xbar_ndr       (home_xbar_ndr),
    .xbar_home_ndr_ready (xbar_home_ndr_ready),
    .home_xbar_drs_valid (home_xbar_drs_valid),
    .home_xbar_drs       (home_xbar_drs),
    .xbar_home_drs_ready (xbar_home_drs_ready)
  );

  // Load level
  lpc_home_level #(
    .HOME_ENTRIES (HOST_ENTRIES),
    .QUEUE_ENTRIES(BUF_ENTRIES),
    .SPARE_ENTRIES(BgEntries)
  ) u_level (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_home_level     (regs_home_level),
    .trk_level_free_count(trk_level_free_count),
    .disp_level_queued   (disp_level_queued),
    .level_rsp_load      (level_rsp_load)
  );

endmodule
