// Lena-PMC top level

module lpc_top
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  parameter  int unsigned SF_ENTRIES      = 65536,
  parameter  int unsigned NUM_DECODERS    = 8,
  parameter  int unsigned MEDIA_EXTENTS   = 256,
  parameter  int unsigned EXTENT_SHIFT    = 28,
  parameter  int unsigned MEDIA_ID_WIDTH  = 4,
  parameter  int unsigned REQ_CREDITS     = 16,
  parameter  int unsigned XBAR_DEPTH      = 2,
  parameter  int unsigned READ_BUF_SLOTS  = 64,
  parameter  bit          FEATURE_SF      = 1'b1,
  parameter  bit          FEATURE_DC      = 1'b1,
  parameter  bit          FEATURE_SCRUB   = 1'b1,
  parameter  bit          FEATURE_QOS_REG = 1'b1,
  localparam int unsigned AXI_ADDR_W      = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS)
) (
  input logic clk,
  input logic rst_n,

  // Host REQ
  input  logic      [NUM_HOSTS-1:0] host_req_valid,
  input  host_req_t [NUM_HOSTS-1:0] host_req,
  output logic      [NUM_HOSTS-1:0] host_req_credit,

  // Host NDR
  output logic      [NUM_HOSTS-1:0] host_ndr_valid,
  output host_ndr_t [NUM_HOSTS-1:0] host_ndr,
  input  logic      [NUM_HOSTS-1:0] host_ndr_credit,

  // Host DRS
  output logic      [NUM_HOSTS-1:0] host_drs_valid,
  output host_drs_t [NUM_HOSTS-1:0] host_drs,
  input  logic      [NUM_HOSTS-1:0] host_drs_credit,

  // Host BIREQ
  output logic        [NUM_HOSTS-1:0] host_bireq_valid,
  output host_bireq_t [NUM_HOSTS-1:0] host_bireq,
  input  logic        [NUM_HOSTS-1:0] host_bireq_credit,

  // Host BIRSP
  input  logic        [NUM_HOSTS-1:0] host_birsp_valid,
  input  host_birsp_t [NUM_HOSTS-1:0] host_birsp,
  output logic        [NUM_HOSTS-1:0] host_birsp_credit,

  // Media AW
  output logic [NUM_MEDIA-1:0]                     media_awvalid,
  input  logic [NUM_MEDIA-1:0]                     media_awready,
  output logic [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_awid,
  output logic [NUM_MEDIA-1:0][    AXI_ADDR_W-1:0] media_awaddr,
  output logic [NUM_MEDIA-1:0][       AxiLenW-1:0] media_awlen,
  output logic [NUM_MEDIA-1:0][      AxiSizeW-1:0] media_awsize,
  output logic [NUM_MEDIA-1:0][     AxiBurstW-1:0] media_awburst,

  // Media W
  output logic [NUM_MEDIA-1:0]            media_wvalid,
  input  logic [NUM_MEDIA-1:0]            media_wready,
  output logic [NUM_MEDIA-1:0][DataW-1:0] media_wdata,
  output logic [NUM_MEDIA-1:0][MaskW-1:0] media_wstrb,
  output logic [NUM_MEDIA-1:0]            media_wlast,
  output logic [NUM_MEDIA-1:0]            media_wuser,

  // Media B
  input  logic [NUM_MEDIA-1:0]                     media_bvalid,
  output logic [NUM_MEDIA-1:0]                     media_bready,
  input  logic [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_bid,
  input  logic [NUM_MEDIA-1:0][      AxiRespW-1:0] media_bresp,

  // Media AR
  output logic [NUM_MEDIA-1:0]                     media_arvalid,
  input  logic [NUM_MEDIA-1:0]                     media_arready,
  output logic [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_arid,
  output logic [NUM_MEDIA-1:0][    AXI_ADDR_W-1:0] media_araddr,
  output logic [NUM_MEDIA-1:0][       AxiLenW-1:0] media_arlen,
  output logic [NUM_MEDIA-1:0][      AxiSizeW-1:0] media_arsize,
  output logic [NUM_MEDIA-1:0][     AxiBurstW-1:0] media_arburst,

  // Media R
  input  logic [NUM_MEDIA-1:0]                     media_rvalid,
  output logic [NUM_MEDIA-1:0]                     media_rready,
  input  logic [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_rid,
  input  logic [NUM_MEDIA-1:0][         DataW-1:0] media_rdata,
  input  logic [NUM_MEDIA-1:0][      AxiRespW-1:0] media_rresp,
  input  logic [NUM_MEDIA-1:0]                     media_rlast,
  input  logic [NUM_MEDIA-1:0][    MediaUserW-1:0] media_ruser,

  // APB4 completer
  input  logic                apb_psel,
  input  logic                apb_penable,
  input  logic                apb_pwrite,
  input  logic [ApbAddrW-1:0] apb_paddr,
  input  logic [ApbDataW-1:0] apb_pwdata,
  input  logic [ApbStrbW-1:0] apb_pstrb,
  input  logic [ApbProtW-1:0] apb_pprot,
  output logic [ApbDataW-1:0] apb_prdata,
  output logic                apb_pready,
  output logic                apb_pslverr,

  output logic irq
);

  // Check parameter ranges
  if (NUM_HOSTS < MinHosts || NUM_HOSTS > MaxHosts) begin : g_bad_hosts
    $error("NUM_HOSTS must lie in 1 to 8");
  end
  if (NUM_MEDIA < MinMedia || NUM_MEDIA > MaxMedia) begin : g_bad_media
    $error("NUM_MEDIA must lie in 1 to 16");
  end
  if (TRACKER_ENTRIES < MinTrackerEntries || TRACKER_ENTRIES > MaxTrackerEntries)
  begin : g_bad_tracker
    $error("TRACKER_ENTRIES must lie in 64 to 2048");
  end
  if (TRACKER_ENTRIES / NUM_MEDIA < MinHomeEntries) begin : g_bad_home_entries
    $error("TRACKER_ENTRIES / NUM_MEDIA must be at least 8 entries per home");
  end
  if (SF_ENTRIES < MinSfEntries || SF_ENTRIES > MaxSfEntries) begin : g_bad_sf
    $error("SF_ENTRIES must lie in 4096 to 131072");
  end
  if (NUM_DECODERS < MinDecoders || NUM_DECODERS > MaxDecoders) begin : g_bad_decoders
    $error("NUM_DECODERS must lie in 1 to 8");
  end
  if (MEDIA_EXTENTS < MinMediaExtents || MEDIA_EXTENTS > MaxMediaExtents ||
      (MEDIA_EXTENTS & (MEDIA_EXTENTS - 1)) != 0) begin : g_bad_extents
    $error("MEDIA_EXTENTS must be a power of two in 16 to 1024");
  end
  if (EXTENT_SHIFT < MinExtentShift || EXTENT_SHIFT > MaxExtentShift) begin : g_bad_shift
    $error("EXTENT_SHIFT must lie in 14 to 28");
  end
  if (MEDIA_ID_WIDTH < MinMediaIdWidth || MEDIA_ID_WIDTH > MaxMediaIdWidth) begin : g_bad_id
    $error("MEDIA_ID_WIDTH must lie in 2 to 8");
  end
  if (REQ_CREDITS < MinReqCredits || REQ_CREDITS > MaxReqCredits) begin : g_bad_credits
    $error("REQ_CREDITS must lie in 8 to 64");
  end
  if (XBAR_DEPTH < MinXbarDepth || XBAR_DEPTH > MaxXbarDepth) begin : g_bad_xbar
    $error("XBAR_DEPTH must lie in 1 to 8");
  end
  if (READ_BUF_SLOTS < MinReadBufSlots || READ_BUF_SLOTS > MaxReadBufSlots) begin : g_bad_rbuf
    $error("READ_BUF_SLOTS must lie in 8 to 256");
  end
  if (FEATURE_SF && !FEATURE_DC) begin : g_bad_features
    $error("FEATURE_SF needs FEATURE_DC");
  end

  logic                                                 rst_n_sync;

  // Host side and homes
  logic           [NUM_MEDIA-1:0][       NUM_HOSTS-1:0] xbar_home_req_valid;
  dec_req_t       [NUM_MEDIA-1:0][       NUM_HOSTS-1:0] xbar_home_req;
  logic           [NUM_MEDIA-1:0][       NUM_HOSTS-1:0] home_xbar_req_pop;
  logic           [NUM_MEDIA-1:0][       NUM_HOSTS-1:0] xbar_home_birsp_valid;
  birsp_msg_t     [NUM_MEDIA-1:0][       NUM_HOSTS-1:0] xbar_home_birsp;
  logic           [NUM_MEDIA-1:0][       NUM_HOSTS-1:0] home_xbar_birsp_pop;
  logic           [NUM_MEDIA-1:0]                       home_xbar_ndr_valid;
  ndr_msg_t       [NUM_MEDIA-1:0]                       home_xbar_ndr;
  logic           [NUM_MEDIA-1:0][       NUM_HOSTS-1:0] xbar_home_ndr_ready;
  logic           [NUM_MEDIA-1:0]                       home_xbar_drs_valid;
  drs_msg_t       [NUM_MEDIA-1:0]                       home_xbar_drs;
  logic           [NUM_MEDIA-1:0][       NUM_HOSTS-1:0] xbar_home_drs_ready;
  logic           [NUM_MEDIA-1:0]                       home_xbar_bireq_valid;
  bireq_msg_t     [NUM_MEDIA-1:0]                       home_xbar_bireq;
  logic           [NUM_MEDIA-1:0][       NUM_HOSTS-1:0] xbar_home_bireq_ready;

  // Configuration and host side
  logic                                                 cap_port_init_done;
  logic           [NUM_HOSTS-1:0]                       regs_dec_cfg_valid;
  dec_cfg_t       [NUM_HOSTS-1:0]                       regs_dec_cfg;
  logic           [NUM_HOSTS-1:0]                       dec_regs_cfg_done;
  dec_status_e    [NUM_HOSTS-1:0]                       dec_regs_cfg_status;
  logic           [NUM_HOSTS-1:0]                       port_ras_err_valid;
  err_rec_t       [NUM_HOSTS-1:0]                       port_ras_err;
  logic           [NUM_HOSTS-1:0]                       dec_ras_err_valid;
  err_rec_t       [NUM_HOSTS-1:0]                       dec_ras_err;

  // Configuration and homes
  logic           [NUM_MEDIA-1:0]                       cap_home_cfg_valid;
  cfg_op_t        [NUM_MEDIA-1:0]                       cap_home_cfg;
  logic           [NUM_MEDIA-1:0]                       home_cap_cfg_ready;
  logic           [NUM_MEDIA-1:0]                       home_cap_drain_valid;
  logic           [NUM_MEDIA-1:0][    ExtentIndexW-1:0] home_cap_drain_extent;
  logic           [NUM_MEDIA-1:0]                       san_home_bg_valid;
  bg_op_t         [NUM_MEDIA-1:0]                       san_home_bg;
  logic           [NUM_MEDIA-1:0]                       home_san_bg_ready;
  logic           [NUM_MEDIA-1:0]                       home_san_done_valid;
  bg_done_t       [NUM_MEDIA-1:0]                       home_san_done;
  qos_host_cfg_t  [NUM_HOSTS-1:0]                       regs_home_qos;
  qos_level_cfg_t                                       regs_home_level;
  qos_reg_cfg_t   [NUM_HOSTS-1:0]                       regs_host_reg;
  logic           [NUM_MEDIA-1:0]                       home_ras_drop;
  logic           [NUM_MEDIA-1:0][HomeErrProducers-1:0] home_ras_err_valid;
  err_rec_t       [NUM_MEDIA-1:0][HomeErrProducers-1:0] home_ras_err;
  logic           [NUM_MEDIA-1:0]                       home_regs_corrected;

  // Synchronize reset release
  lpc_reset_sync u_reset_sync (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(rst_n_sync)
  );

  // Host ports, decoders and crossbars
  lpc_host_side #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .NUM_DECODERS   (NUM_DECODERS),
    .MEDIA_EXTENTS  (MEDIA_EXTENTS),
    .EXTENT_SHIFT   (EXTENT_SHIFT),
    .REQ_CREDITS    (REQ_CREDITS),
    .XBAR_DEPTH     (XBAR_DEPTH),
    .FEATURE_QOS_REG(FEATURE_QOS_REG)
  ) u_host_side (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .host_req_valid       (host_req_valid),
    .host_req             (host_req),
    .host_req_credit      (host_req_credit),
    .host_ndr_valid       (host_ndr_valid),
    .host_ndr             (host_ndr),
    .host_ndr_credit      (host_ndr_credit),
    .host_drs_valid       (host_drs_valid),
    .host_drs             (host_drs),
    .host_drs_credit      (host_drs_credit),
    .host_bireq_valid     (host_bireq_valid),
    .host_bireq           (host_bireq),
    .host_bireq_credit    (host_bireq_credit),
    .host_birsp_valid     (host_birsp_valid),
    .host_birsp           (host_birsp),
    .host_birsp_credit    (host_birsp_credit),
    .xbar_home_req_valid  (xbar_home_req_valid),
    .xbar_home_req        (xbar_home_req),
    .home_xbar_req_pop    (home_xbar_req_pop),
    .xbar_home_birsp_valid(xbar_home_birsp_valid),
    .xbar_home_birsp      (xbar_home_birsp),
    .home_xbar_birsp_pop  (home_xbar_birsp_pop),
    .home_xbar_ndr_valid  (home_xbar_ndr_valid),
    .home_xbar_ndr        (home_xbar_ndr),
    .xbar_home_ndr_ready  (xbar_home_ndr_ready),
    .home_xbar_drs_valid  (home_xbar_drs_valid),
    .home_xbar_drs        (home_xbar_drs),
    .xbar_home_drs_ready  (xbar_home_drs_ready),
    .home_xbar_bireq_valid(home_xbar_bireq_valid),
    .home_xbar_bireq      (home_xbar_bireq),
    .xbar_home_bireq_ready(xbar_home_bireq_ready),
    .cap_port_init_done   (cap_port_init_done),
    .regs_dec_cfg_valid   (regs_dec_cfg_valid),
    .regs_dec_cfg         (regs_dec_cfg),
    .dec_regs_cfg_done    (dec_regs_cfg_done),
    .dec_regs_cfg_status  (dec_regs_cfg_status),
    .port_ras_err_valid   (port_ras_err_valid),
    .port_ras_err         (port_ras_err),
    .dec_ras_err_valid    (dec_ras_err_valid),
    .dec_ras_err          (dec_ras_err),
    .regs_host_reg        (regs_host_reg)
  );

  // Home slices
  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home
    lpc_home #(
      .NUM_HOSTS      (NUM_HOSTS),
      .NUM_MEDIA      (NUM_MEDIA),
      .TRACKER_ENTRIES(TRACKER_ENTRIES),
      .SF_ENTRIES     (SF_ENTRIES),
      .MEDIA_EXTENTS  (MEDIA_EXTENTS),
      .EXTENT_SHIFT   (EXTENT_SHIFT),
      .MEDIA_ID_WIDTH (MEDIA_ID_WIDTH),
      .READ_BUF_SLOTS (READ_BUF_SLOTS),
      .FEATURE_DC     (FEATURE_DC),
      .FEATURE_SF     (FEATURE_SF)
    ) u_home (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .top_home_index       (MediaW'(m)),
      .xbar_home_req_valid  (xbar_home_req_valid[m]),
      .xbar_home_req        (xbar_home_req[m]),
      .home_xbar_req_pop    (home_xbar_req_pop[m]),
      .xbar_home_birsp_valid(xbar_home_birsp_valid[m]),
      .xbar_home_birsp      (xbar_home_birsp[m]),
      .home_xbar_birsp_pop  (home_xbar_birsp_pop[m]),
      .home_xbar_ndr_valid  (home_xbar_ndr_valid[m]),
      .home_xbar_ndr        (home_xbar_ndr[m]),
      .xbar_home_ndr_ready  (xbar_home_ndr_ready[m]),
      .home_xbar_drs_valid  (home_xbar_drs_valid[m]),
      .home_xbar_drs        (home_xbar_drs[m]),
      .xbar_home_drs_ready  (xbar_home_drs_ready[m]),
      .home_xbar_bireq_valid(home_xbar_bireq_valid[m]),
      .home_xbar_bireq      (home_xbar_bireq[m]),
      .xbar_home_bireq_ready(xbar_home_bireq_ready[m]),
      .cap_home_cfg_valid   (cap_home_cfg_valid[m]),
      .cap_home_cfg         (cap_home_cfg[m]),
      .home_cap_cfg_ready   (home_cap_cfg_ready[m]),
      .home_cap_drain_valid (home_cap_drain_valid[m]),
      .home_cap_drain_extent(home_cap_drain_extent[m]),
      .san_home_bg_valid    (san_home_bg_valid[m]),
      .san_home_bg          (san_home_bg[m]),
      .home_san_bg_ready    (home_san_bg_ready[m]),
      .home_san_done_valid  (home_san_done_valid[m]),
      .home_san_done        (home_san_done[m]),
      .regs_home_qos        (regs_home_qos),
      .regs_home_level      (regs_home_level),
      .home_ras_drop        (home_ras_drop[m]),
      .home_ras_err_valid   (home_ras_err_valid[m]),
      .home_ras_err         (home_ras_err[m]),
      .home_regs_corrected  (home_regs_corrected[m]),
      .media_awvalid        (media_awvalid[m]),
      .media_awready        (media_awready[m]),
      .media_awid           (media_awid[m]),
      .media_awaddr         (media_awaddr[m]),
      .media_awlen          (media_awlen[m]),
      .media_awsize         (media_awsize[m]),
      .media_awburst        (media_awburst[m]),
      .media_wvalid         (media_wvalid[m]),
      .media_wready         (media_wready[m]),
      .media_wdata          (media_wdata[m]),
      .media_wstrb          (media_wstrb[m]),
      .media_wlast          (media_wlast[m]),
      .media_wuser          (media_wuser[m]),
      .media_bvalid         (media_bvalid[m]),
      .media_bready         (media_bready[m]),
      .media_bid            (media_bid[m]),
      .media_bresp          (media_bresp[m]),
      .media_arvalid        (media_arvalid[m]),
      .media_arready        (media_arready[m]),
      .media_arid           (media_arid[m]),
      .media_araddr         (media_araddr[m]),
      .media_arlen          (media_arlen[m]),
      .media_arsize         (media_arsize[m]),
      .media_arburst        (media_arburst[m]),
      .media_rvalid         (media_rvalid[m]),
      .media_rready         (media_rready[m]),
      .media_rid            (media_rid[m]),
      .media_rdata          (media_rdata[m]),
      .media_rresp          (media_rresp[m]),
      .media_rlast          (media_rlast[m]),
      .media_ruser          (media_ruser[m])
    );
  end

  // Configuration units
  lpc_config #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .NUM_DECODERS   (NUM_DECODERS),
    .MEDIA_EXTENTS  (MEDIA_EXTENTS),
    .EXTENT_SHIFT   (EXTENT_SHIFT),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .SF_ENTRIES     (SF_ENTRIES),
    .MEDIA_ID_WIDTH (MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS (READ_BUF_SLOTS),
    .FEATURE_SF     (FEATURE_SF),
    .FEATURE_DC     (FEATURE_DC),
    .FEATURE_SCRUB  (FEATURE_SCRUB),
    .FEATURE_QOS_REG(FEATURE_QOS_REG)
  ) u_config (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pwdata           (apb_pwdata),
    .apb_pstrb            (apb_pstrb),
    .apb_pprot            (apb_pprot),
    .apb_prdata           (apb_prdata),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .irq                  (irq),
    .cap_port_init_done   (cap_port_init_done),
    .regs_dec_cfg_valid   (regs_dec_cfg_valid),
    .regs_dec_cfg         (regs_dec_cfg),
    .dec_regs_cfg_done    (dec_regs_cfg_done),
    .dec_regs_cfg_status  (dec_regs_cfg_status),
    .port_ras_err_valid   (port_ras_err_valid),
    .port_ras_err         (port_ras_err),
    .dec_ras_err_valid    (dec_ras_err_valid),
    .dec_ras_err          (dec_ras_err),
    .cap_home_cfg_valid   (cap_home_cfg_valid),
    .cap_home_cfg         (cap_home_cfg),
    .home_cap_cfg_ready   (home_cap_cfg_ready),
    .home_cap_drain_valid (home_cap_drain_valid),
    .home_cap_drain_extent(home_cap_drain_extent),
    .san_home_bg_valid    (san_home_bg_valid),
    .san_home_bg          (san_home_bg),
    .home_san_bg_ready    (home_san_bg_ready),
    .home_san_done_valid  (home_san_done_valid),
    .home_san_done        (home_san_done),
    .regs_home_qos        (regs_home_qos),
    .regs_home_level      (regs_home_level),
    .regs_host_reg        (regs_host_reg),
    .home_ras_drop        (home_ras_drop),
    .home_ras_err_valid   (home_ras_err_valid),
    .home_ras_err         (home_ras_err),
    .home_regs_corrected  (home_regs_corrected)
  );

endmodule
