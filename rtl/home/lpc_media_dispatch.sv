// Home media dispatch

module lpc_media_dispatch
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned HOME_ENTRIES   = 64,
  parameter  int unsigned MEDIA_ID_WIDTH = 4,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  parameter  int unsigned EXTENT_SHIFT   = 28,
  parameter  int unsigned MEDIA_EXTENTS  = 256,
  localparam int unsigned AXI_ADDR_W     = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS),
  localparam int unsigned SlotW          = $clog2(READ_BUF_SLOTS),
  localparam int unsigned QueuedW        = $clog2(HOME_ENTRIES + 1)
) (
  input logic clk,
  input logic rst_n,

  // Home number for records
  input logic [MediaW-1:0] top_home_index,

  // Media ops from the pipeline
  input logic                                  pipe_disp_valid,
  input disp_op_t                              pipe_disp,
  input logic     [NUM_HOSTS-1:0][WeightW-1:0] regs_home_weight,

  // Completions to the tracker
  output logic                     disp_trk_rd_done_valid,
  output logic [TrackerIndexW-1:0] disp_trk_rd_done_entry,
  output logic                     disp_trk_wr_done_valid,
  output logic [TrackerIndexW-1:0] disp_trk_wr_done_entry,
  output logic                     disp_trk_wr_done_error,

  // Write-buffer read for W
  output logic                     disp_buf_wread_valid,
  output logic [TrackerIndexW-1:0] disp_buf_wread_entry,
  input  logic [        DataW-1:0] buf_disp_wread_data,
  input  logic [        MaskW-1:0] buf_disp_wread_mask,

  // Slot reservation at AR
  input  logic             buf_disp_slot_valid,
  input  logic [SlotW-1:0] buf_disp_slot,
  output logic             disp_buf_slot_take,
  output logic [HostW-1:0] disp_buf_slot_host,
  output logic [ TagW-1:0] disp_buf_slot_tag,

  // R data into the read buffer
  input  logic             buf_disp_r_hold,
  output logic             disp_buf_rdata_valid,
  output logic [SlotW-1:0] disp_buf_rdata_slot,
  output logic [DataW-1:0] disp_buf_rdata,
  output logic             disp_buf_rdata_poison,

  // Queued ops for load
  output logic [QueuedW-1:0] disp_level_queued,

  // Error records
  output logic     disp_ras_err_valid,
  output err_rec_t disp_ras_err,
  output logic     disp_ras_drop,
  output logic     home_regs_corrected,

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

  localparam int unsigned EntryW = $clog2(HOME_ENTRIES);
  localparam int unsigned ClassW = $clog2(NUM_HOSTS + 1);
  localparam int unsigned CountW = EntryW + 1;
  localparam int unsigned MediaLineW = AXI_ADDR_W - LineOffsetW;

  logic [    EntryW-1:0] disp_entry;
  logic [    ClassW-1:0] disp_class;

  logic                  rd_push;
  logic                  rd_bypass;
  logic                  rq_pick_valid;
  logic [    EntryW-1:0] rq_pick_entry;
  logic                  rq_pick_background;
  logic                  rq_empty;
  logic                  ar_free;
  logic                  ar_from_queue;
  logic                  ar_load;
  logic                  ar_background;
  logic [    EntryW-1:0] ar_entry;
  logic [MediaLineW-1:0] side_ar_line;

  logic                  wr_push;
  logic                  wq_pick_valid;
  logic [    EntryW-1:0] wq_pick_entry;
  logic                  unused_wq_empty;
  logic                  unused_wq_background;
  logic                  aw_load;
  logic [MediaLineW-1:0] side_aw_line;
  logic                  side_aw_poison;

  logic                  read_disp_done_valid;
  logic [    EntryW-1:0] read_disp_done_entry;
  logic                  read_disp_error;
  logic                  read_disp_corrected;
  logic                  write_disp_done_valid;
  logic [    EntryW-1:0] write_disp_done_entry;
  logic                  write_disp_done_error;

  logic [     HostW-1:0] side_rd_host;
  logic [      TagW-1:0] side_rd_tag;
  logic [LocalLineW-1:0] side_rd_line;
  logic                  side_rd_background;
  logic [     HostW-1:0] side_wr_host;
  logic [      TagW-1:0] side_wr_tag;
  logic [LocalLineW-1:0] side_wr_line;
  logic                  side_wr_background;

  logic [    CountW-1:0] queued_q;

  // Split the incoming op
  assign disp_entry = pipe_disp.entry[EntryW-1:0];
  assign disp_class = pipe_disp.background ? ClassW'(NUM_HOSTS) : ClassW'(pipe_disp.host);

  if (EntryW < TrackerIndexW) begin : g_entry_high
    // Unused high entry bits
    logic unused_entry_high;
    assign unused_entry_high = ^pipe_disp.entry[TrackerIndexW-1:EntryW];
  end

  // Record ops by entry
  lpc_media_side #(
    .HOME_ENTRIES (HOME_ENTRIES),
    .EXTENT_SHIFT (EXTENT_SHIFT),
    .MEDIA_EXTENTS(MEDIA_EXTENTS)
  ) u_side (
    .clk                  (clk),
    .pipe_disp_valid      (pipe_disp_valid),
    .pipe_disp            (pipe_disp),
    .rd_bypass            (rd_bypass),
    .rq_pick_entry        (rq_pick_entry),
    .side_ar_line         (side_ar_line),
    .disp_buf_slot_host   (disp_buf_slot_host),
    .disp_buf_slot_tag    (disp_buf_slot_tag),
    .wq_pick_entry        (wq_pick_entry),
    .side_aw_line         (side_aw_line),
    .side_aw_poison       (side_aw_poison),
    .read_disp_done_entry (read_disp_done_entry),
    .side_rd_host         (side_rd_host),
    .side_rd_tag          (side_rd_tag),
    .side_rd_line         (side_rd_line),
    .side_rd_background   (side_rd_background),
    .write_disp_done_entry(write_disp_done_entry),
    .side_wr_host         (side_wr_host),
    .side_wr_tag          (side_wr_tag),
    .side_wr_line         (side_wr_line),
    .side_wr_background   (side_wr_background)
  );

  // Read queues
  // A host read took its read-buffer room when the home took it, so only a free
  // slot is needed at AR. Scrub reads, the only background reads, need none.
  assign rd_bypass       = pipe_disp_valid && !pipe_disp.write && rq_empty && ar_free &&
                           (buf_disp_slot_valid || pipe_disp.background);
  assign rd_push = pipe_disp_valid && !pipe_disp.write && !rd_bypass;
  assign ar_from_queue = rq_pick_valid && ar_free && (buf_disp_slot_valid || rq_pick_background);
  assign ar_load = rd_bypass || ar_from_queue;

  lpc_media_queues #(
    .NUM_HOSTS   (NUM_HOSTS),
    .HOME_ENTRIES(HOME_ENTRIES)
  ) u_read_queues (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_home_weight(regs_home_weight),
    .host_ready      ('1),
    .push_valid      (rd_push),
    .push_class      (disp_class),
    .push_entry      (disp_entry),
    .pick_valid      (rq_pick_valid),
    .pick_entry      (rq_pick_entry),
    .pick_background (rq_pick_background),
    .pick_take       (ar_from_queue),
    .bypass_take     (rd_bypass),
    .bypass_class    (disp_class),
    .empty           (rq_empty)
  );

  // Select the AR source
  // The bypass runs only while every read queue is empty.
  assign ar_entry = rd_bypass ? disp_entry : rq_pick_entry;
  assign ar_background = rd_bypass ? pipe_disp.background : rq_pick_background;

  // Reserve the slot
  assign disp_buf_slot_take = ar_load && !ar_background;

  // Read path
  lpc_media_read #(
    .HOME_ENTRIES  (HOME_ENTRIES),
    .MEDIA_ID_WIDTH(MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS(READ_BUF_SLOTS),
    .EXTENT_SHIFT  (EXTENT_SHIFT),
    .MEDIA_EXTENTS (MEDIA_EXTENTS)
  ) u_read (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ar_free              (ar_free),
    .ar_load              (ar_load),
    .ar_background        (ar_background),
    .ar_entry             (ar_entry),
    .side_ar_line         (side_ar_line),
    .buf_disp_slot        (buf_disp_slot),
    .media_arvalid        (media_arvalid),
    .media_arready        (media_arready),
    .media_arid           (media_arid),
    .media_araddr         (media_araddr),
    .media_arlen          (media_arlen),
    .media_arsize         (media_arsize),
    .media_arburst        (media_arburst),
    .media_rvalid         (media_rvalid),
    .media_rready         (media_rready),
    .media_rid            (media_rid),
    .media_rdata          (media_rdata),
    .media_rresp          (media_rresp),
    .media_rlast          (media_rlast),
    .media_ruser          (media_ruser),
    .buf_disp_r_hold      (buf_disp_r_hold),
    .disp_buf_rdata_valid (disp_buf_rdata_valid),
    .disp_buf_rdata_slot  (disp_buf_rdata_slot),
    .disp_buf_rdata       (disp_buf_rdata),
    .disp_buf_rdata_poison(disp_buf_rdata_poison),
    .read_disp_done_valid (read_disp_done_valid),
    .read_disp_done_entry (read_disp_done_entry),
    .read_disp_error      (read_disp_error),
    .read_disp_corrected  (read_disp_corrected)
  );

  // Write queues
  assign wr_push = pipe_disp_valid && pipe_disp.write;

  lpc_media_queues #(
    .NUM_HOSTS   (NUM_HOSTS),
    .HOME_ENTRIES(HOME_ENTRIES)
  ) u_write_queues (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_home_weight(regs_home_weight),
    .host_ready      ('1),
    .push_valid      (wr_push),
    .push_class      (disp_class),
    .push_entry      (disp_entry),
    .pick_valid      (wq_pick_valid),
    .pick_entry      (wq_pick_entry),
    .pick_background (unused_wq_background),
    .pick_take       (aw_load),
    .bypass_take     (1'b0),
    .bypass_class    (disp_class),
    .empty           (unused_wq_empty)
  );

  // Write path
  lpc_media_write #(
    .HOME_ENTRIES  (HOME_ENTRIES),
    .MEDIA_ID_WIDTH(MEDIA_ID_WIDTH),
    .EXTENT_SHIFT  (EXTENT_SHIFT),
    .MEDIA_EXTENTS (MEDIA_EXTENTS)
  ) u_write (
    .clk                  (clk),
    .rst_n                (rst_n),
    .wq_pick_valid        (wq_pick_valid),
    .wq_pick_entry        (wq_pick_entry),
    .aw_load              (aw_load),
    .side_aw_line         (side_aw_line),
    .side_aw_poison       (side_aw_poison),
    .disp_buf_wread_valid (disp_buf_wread_valid),
    .disp_buf_wread_entry (disp_buf_wread_entry),
    .buf_disp_wread_data  (buf_disp_wread_data),
    .buf_disp_wread_mask  (buf_disp_wread_mask),
    .media_awvalid        (media_awvalid),
    .media_awready        (media_awready),
    .media_awid           (media_awid),
    .media_awaddr         (media_awaddr),
    .media_awlen          (media_awlen),
    .media_awsize         (media_awsize),
    .media_awburst        (media_awburst),
    .media_wvalid         (media_wvalid),
    .media_wready         (media_wready),
    .media_wdata          (media_wdata),
    .media_wstrb          (media_wstrb),
    .media_wlast          (media_wlast),
    .media_wuser          (media_wuser),
    .media_bvalid         (media_bvalid),
    .media_bready         (media_bready),
    .media_bid            (media_bid),
    .media_bresp          (media_bresp),
    .write_disp_done_valid(write_disp_done_valid),
    .write_disp_done_entry(write_disp_done_entry),
    .write_disp_done_error(write_disp_done_error)
  );

  // Completions to the tracker
  assign disp_trk_rd_done_valid = read_disp_done_valid;
  assign disp_trk_rd_done_entry = TrackerIndexW'(read_disp_done_entry);
  assign disp_trk_wr_done_valid = write_disp_done_valid;
  assign disp_trk_wr_done_entry = TrackerIndexW'(write_disp_done_entry);
  assign disp_trk_wr_done_error = write_disp_done_error;
  assign home_regs_corrected    = read_disp_corrected;

  // Error records
  lpc_media_records u_records (
    .clk                  (clk),
    .rst_n                (rst_n),
    .top_home_index       (top_home_index),
    .read_disp_error      (read_disp_error),
    .side_rd_host         (side_rd_host),
    .side_rd_tag          (side_rd_tag),
    .side_rd_line         (side_rd_line),
    .side_rd_background   (side_rd_background),
    .write_disp_done_valid(write_disp_done_valid),
    .write_disp_done_error(write_disp_done_error),
    .side_wr_host         (side_wr_host),
    .side_wr_tag          (side_wr_tag),
    .side_wr_line         (side_wr_line),
    .side_wr_background   (side_wr_background),
    .disp_ras_err_valid   (disp_ras_err_valid),
    .disp_ras_err         (disp_ras_err),
    .disp_ras_drop        (disp_ras_drop)
  );

  // Count queued ops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else if (rd_push || wr_push || ar_from_queue || aw_load) begin
      queued_q <= queued_q + CountW'(rd_push || wr_push) - CountW'(ar_from_queue) -
                  CountW'(aw_load);
    end
  end

  assign disp_level_queued = QueuedW'(queued_q);

  // Unused write-queue flags
  logic unused_dispatch;
  assign unused_dispatch = unused_wq_empty ^ unused_wq_background;

endmodule
