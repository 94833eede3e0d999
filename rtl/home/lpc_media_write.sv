// Media write path

module lpc_media_write
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES   = 64,
  parameter  int unsigned MEDIA_ID_WIDTH = 4,
  parameter  int unsigned EXTENT_SHIFT   = 28,
  parameter  int unsigned MEDIA_EXTENTS  = 256,
  localparam int unsigned AXI_ADDR_W     = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS),
  localparam int unsigned MediaLineW     = AXI_ADDR_W - LineOffsetW,
  localparam int unsigned EntryW         = $clog2(HOME_ENTRIES)
) (
  input logic clk,
  input logic rst_n,

  // AW issue
  input  logic                  wq_pick_valid,
  input  logic [    EntryW-1:0] wq_pick_entry,
  output logic                  aw_load,
  input  logic [MediaLineW-1:0] side_aw_line,
  input  logic                  side_aw_poison,

  // Write-buffer read for W
  output logic                     disp_buf_wread_valid,
  output logic [TrackerIndexW-1:0] disp_buf_wread_entry,
  input  logic [        DataW-1:0] buf_disp_wread_data,
  input  logic [        MaskW-1:0] buf_disp_wread_mask,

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

  // Write completions
  output logic              write_disp_done_valid,
  output logic [EntryW-1:0] write_disp_done_entry,
  output logic              write_disp_done_error
);

  localparam int unsigned IdCount = 1 << MEDIA_ID_WIDTH;
  localparam int unsigned RespError = 1;
  localparam int unsigned WLevelW = 2;
  localparam int unsigned WUsedW = 3;
  localparam int unsigned WBeatW = 1 + MaskW + DataW;
  localparam logic [AxiBurstW-1:0] BurstIncr = 2'b01;
  localparam logic [AxiSizeW-1:0] SizeLine = AxiSizeW'(LineOffsetW);

  logic                      wr_done_valid_q;
  logic [        EntryW-1:0] wr_done_entry_q;
  logic                      wr_done_error_q;

  logic                      aw_free;
  logic                      aw_valid_q;
  logic [MEDIA_ID_WIDTH-1:0] aw_id_q;
  logic [    AXI_ADDR_W-1:0] aw_addr_q;
  logic [        EntryW-1:0] aw_entry_q;
  logic                      aw_handshake;

  logic                      w_inflight_q;
  logic                      w_inflight_poison_q;
  logic                      w_pop;
  logic [       WLevelW-1:0] w_level;
  logic [        WUsedW-1:0] w_used;
  logic                      w_room;
  logic                      w_empty;
  logic                      unused_w_full;
  logic [        WBeatW-1:0] w_head;

  logic                      b_ready_q;
  logic                      b_handshake;
  logic                      b_valid_q;
  logic [MEDIA_ID_WIDTH-1:0] b_id_q;
  logic                      b_error_q;
  logic [        EntryW-1:0] b_entry;
  logic [       IdCount-1:0] wr_id_busy;

  // Issue AW and W read
  assign aw_free  = !aw_valid_q || media_awready;
  assign w_pop    = media_wvalid && media_wready;
  assign w_used   = WUsedW'(w_level) + WUsedW'(w_inflight_q) - WUsedW'(w_pop);
  assign w_room   = (w_used < WUsedW'(2));
  assign aw_load  = wq_pick_valid && aw_free && w_room;

  assign disp_buf_wread_valid = aw_load;
  assign disp_buf_wread_entry = TrackerIndexW'(wq_pick_entry);

  // Load the AW register
  // The media ID is the low line bits, so ops on one line keep their order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_id_q    <= '0;
      aw_entry_q <= '0;
    end else if (aw_load) begin
      aw_id_q    <= side_aw_line[MEDIA_ID_WIDTH-1:0];
      aw_entry_q <= wq_pick_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_addr_q <= {side_aw_line, {LineOffsetW{1'b0}}};
    end
  end

  assign aw_handshake  = aw_valid_q && media_awready;
  assign media_awvalid = aw_valid_q;
  assign media_awid    = aw_id_q;
  assign media_awaddr  = aw_addr_q;
  assign media_awlen   = '0;
  assign media_awsize  = SizeLine;
  assign media_awburst = BurstIncr;

  // W beats in AW order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_inflight_q <= 1'b0;
    end else begin
      w_inflight_q <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      w_inflight_poison_q <= side_aw_poison;
    end
  end

  lpc_fifo #(
    .WIDTH    (WBeatW),
    .DEPTH    (2),
    .PAYLOAD_W(WBeatW)
  ) u_w_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (w_inflight_q),
    .push_data({w_inflight_poison_q, buf_disp_wread_mask, buf_disp_wread_data}),
    .pop      (w_pop),
    .pop_data (w_head),
    .full     (unused_w_full),
    .empty    (w_empty),
    .level    (w_level)
  );

  assign media_wvalid = !w_empty;
  assign media_wuser  = w_head[WBeatW-1];
  assign media_wstrb  = w_head[DataW+:MaskW];
  assign media_wdata  = w_head[DataW-1:0];
  assign media_wlast  = 1'b1;

  // Write order per ID
  lpc_linked_fifos #(
    .KEYS (IdCount),
    .NODES(HOME_ENTRIES)
  ) u_write_ids (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(aw_handshake),
    .push_key  (aw_id_q),
    .push_node (aw_entry_q),
    .pop_valid (b_valid_q),
    .pop_key   (b_id_q),
    .pop_node  (b_entry),
    .nonempty  (wr_id_busy)
  );

  // Accept B after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign media_bready = b_ready_q;
  assign b_handshake  = media_bvalid && b_ready_q;

  // B register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_handshake;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_id_q    <= '0;
      b_error_q <= 1'b0;
    end else if (b_handshake) begin
      b_id_q    <= media_bid;
      b_error_q <= media_bresp[RespError];
    end
  end

  // Write completions to the tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_valid_q <= 1'b0;
      wr_done_error_q <= 1'b0;
    end else begin
      wr_done_valid_q <= b_valid_q;
      wr_done_error_q <= b_valid_q && b_error_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_entry_q <= '0;
    end else if (b_valid_q) begin
      wr_done_entry_q <= b_entry;
    end
  end

  assign write_disp_done_valid = wr_done_valid_q;
  assign write_disp_done_entry = wr_done_entry_q;
  assign write_disp_done_error = wr_done_error_q;

  // Unused write-side bits
  logic unused_write;
  assign unused_write = media_bresp[0] ^ (^wr_id_busy) ^ unused_w_full;

endmodule
