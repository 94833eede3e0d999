// Lena-PMC top level

module lpc_top
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 4,
  parameter int unsigned NUM_MEDIA       = 8,
  parameter int unsigned TRACKER_ENTRIES = 512,
  parameter int unsigned SF_ENTRIES      = 65536,
  parameter int unsigned NUM_DECODERS    = 8,
  parameter int unsigned MEDIA_EXTENTS   = 256,
  parameter int unsigned EXTENT_SHIFT    = 28,
  parameter int unsigned MEDIA_ID_WIDTH  = 4,
  parameter int unsigned REQ_CREDITS     = 16,
  parameter int unsigned XBAR_DEPTH      = 2,
  parameter int unsigned READ_BUF_SLOTS  = 64,
  parameter bit          FEATURE_SF      = 1'b1,
  parameter bit          FEATURE_DC      = 1'b1,
  parameter bit          FEATURE_SCRUB   = 1'b1,
  parameter bit          FEATURE_QOS_REG = 1'b1,
  localparam int unsigned AXI_ADDR_W     = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS)
) (
  input  logic                                            clk,
  input  logic                                            rst_n,

  // Host REQ
  input  logic        [NUM_HOSTS-1:0]                     host_req_valid,
  input  host_req_t   [NUM_HOSTS-1:0]                     host_req,
  output logic        [NUM_HOSTS-1:0]                     host_req_credit,

  // Host NDR
  output logic        [NUM_HOSTS-1:0]                     host_ndr_valid,
  output host_ndr_t   [NUM_HOSTS-1:0]                     host_ndr,
  input  logic        [NUM_HOSTS-1:0]                     host_ndr_credit,

  // Host DRS
  output logic        [NUM_HOSTS-1:0]                     host_drs_valid,
  output host_drs_t   [NUM_HOSTS-1:0]                     host_drs,
  input  logic        [NUM_HOSTS-1:0]                     host_drs_credit,

  // Host BIREQ
  output logic        [NUM_HOSTS-1:0]                     host_bireq_valid,
  output host_bireq_t [NUM_HOSTS-1:0]                     host_bireq,
  input  logic        [NUM_HOSTS-1:0]                     host_bireq_credit,

  // Host BIRSP
  input  logic        [NUM_HOSTS-1:0]                     host_birsp_valid,
  input  host_birsp_t [NUM_HOSTS-1:0]                     host_birsp,
  output logic        [NUM_HOSTS-1:0]                     host_birsp_credit,

  // Media AW
  output logic        [NUM_MEDIA-1:0]                     media_awvalid,
  input  logic        [NUM_MEDIA-1:0]                     media_awready,
  output logic        [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_awid,
  output logic        [NUM_MEDIA-1:0][AXI_ADDR_W-1:0]     media_awaddr,
  output logic        [NUM_MEDIA-1:0][7:0]                media_awlen,
  output logic        [NUM_MEDIA-1:0][2:0]                media_awsize,
  output logic        [NUM_MEDIA-1:0][1:0]                media_awburst,

  // Media W
  output logic        [NUM_MEDIA-1:0]                     media_wvalid,
  input  logic        [NUM_MEDIA-1:0]                     media_wready,
  output logic        [NUM_MEDIA-1:0][DataW-1:0]          media_wdata,
  output logic        [NUM_MEDIA-1:0][MaskW-1:0]          media_wstrb,
  output logic        [NUM_MEDIA-1:0]                     media_wlast,
  output logic        [NUM_MEDIA-1:0]                     media_wuser,

  // Media B
  input  logic        [NUM_MEDIA-1:0]                     media_bvalid,
  output logic        [NUM_MEDIA-1:0]                     media_bready,
  input  logic        [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_bid,
  input  logic        [NUM_MEDIA-1:0][1:0]                media_bresp,

  // Media AR
  output logic        [NUM_MEDIA-1:0]                     media_arvalid,
  input  logic        [NUM_MEDIA-1:0]                     media_arready,
  output logic        [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_arid,
  output logic        [NUM_MEDIA-1:0][AXI_ADDR_W-1:0]     media_araddr,
  output logic        [NUM_MEDIA-1:0][7:0]                media_arlen,
  output logic        [NUM_MEDIA-1:0][2:0]                media_arsize,
  output logic        [NUM_MEDIA-1:0][1:0]                media_arburst,

  // Media R
  input  logic        [NUM_MEDIA-1:0]                     media_rvalid,
  output logic        [NUM_MEDIA-1:0]                     media_rready,
  input  logic        [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_rid,
  input  logic        [NUM_MEDIA-1:0][DataW-1:0]          media_rdata,
  input  logic        [NUM_MEDIA-1:0][1:0]                media_rresp,
  input  logic        [NUM_MEDIA-1:0]                     media_rlast,
  input  logic        [NUM_MEDIA-1:0][1:0]                media_ruser,

  // APB4 completer
  input  logic                                            apb_psel,
  input  logic                                            apb_penable,
  input  logic                                            apb_pwrite,
  input  logic        [15:0]                              apb_paddr,
  input  logic        [31:0]                              apb_pwdata,
  input  logic        [3:0]                               apb_pstrb,
  input  logic        [2:0]                               apb_pprot,
  output logic        [31:0]                              apb_prdata,
  output logic                                            apb_pready,
  output logic                                            apb_pslverr,

  output logic                                            irq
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
  if (XBAR_DEPTH < 1 || XBAR_DEPTH > 8) begin : g_bad_xbar
    $error("XBAR_DEPTH must lie in 1 to 8");
  end
  if (READ_BUF_SLOTS < 8 || READ_BUF_SLOTS > 256) begin : g_bad_rbuf
    $error("READ_BUF_SLOTS must lie in 8 to 256");
  end
  if (FEATURE_SF && !FEATURE_DC) begin : g_bad_features
    $error("FEATURE_SF needs FEATURE_DC");
  end

endmodule
