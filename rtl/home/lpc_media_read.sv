// Media read path

module lpc_media_read
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES   = 64,
  parameter  int unsigned MEDIA_ID_WIDTH = 4,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  parameter  int unsigned EXTENT_SHIFT   = 28,
  parameter  int unsigned MEDIA_EXTENTS  = 256,
  localparam int unsigned AXI_ADDR_W     = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS),
  localparam int unsigned MediaLineW     = AXI_ADDR_W - LineOffsetW,
  localparam int unsigned SlotW          = $clog2(READ_BUF_SLOTS),
  localparam int unsigned EntryW         = $clog2(HOME_ENTRIES),
  localparam int unsigned ReadNodes      = READ_BUF_SLOTS + HOME_ENTRIES,
  localparam int unsigned NodeW          = $clog2(ReadNodes)
) (
  input logic clk,
  input logic rst_n,

  // AR issue
  output logic                  ar_free,
  input  logic                  ar_load,
  input  logic                  ar_background,
  input  logic [    EntryW-1:0] ar_entry,
  input  logic [MediaLineW-1:0] side_ar_line,
  input  logic [     SlotW-1:0] buf_disp_slot,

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
  input  logic [    MediaUserW-1:0] media_ruser,

  // R data into the buffer
  input  logic             buf_disp_r_hold,
  output logic             disp_buf_rdata_valid,
  output logic [SlotW-1:0] disp_buf_rdata_slot,
  output logic [DataW-1:0] disp_buf_rdata,
  output logic             disp_buf_rdata_poison,

  // Read completions
  output logic              read_disp_done_valid,
  output logic [EntryW-1:0] read_disp_done_entry,
  output logic              read_disp_error,
  output logic              read_disp_corrected
);

  localparam int unsigned IdCount = 1 << MEDIA_ID_WIDTH;
  localparam int unsigned RespError = 1;
  localparam int unsigned UserPoison = 0;
  localparam int unsigned UserCorrected = 1;
  localparam logic [AxiBurstW-1:0] BurstIncr = 2'b01;
  localparam logic [AxiSizeW-1:0] SizeLine = AxiSizeW'(LineOffsetW);

  logic [        EntryW-1:0] slot_entry_q    [READ_BUF_SLOTS];

  logic                      rd_done_valid_q;
  logic [        EntryW-1:0] rd_done_entry_q;
  logic                      rd_error_q;
  logic                      corrected_q;

  logic                      ar_valid_q;
  logic [MEDIA_ID_WIDTH-1:0] ar_id_q;
  logic [    AXI_ADDR_W-1:0] ar_addr_q;
  logic [         NodeW-1:0] ar_node_q;
  logic                      ar_handshake;

  logic                      r_ready_q;
  logic                      r_handshake;
  logic                      r_valid_q;
  logic [MEDIA_ID_WIDTH-1:0] r_id_q;
  logic [         DataW-1:0] r_data_q;
  logic                      r_error_q;
  logic [    MediaUserW-1:0] r_user_q;
  logic [         NodeW-1:0] r_node;
  logic                      r_background;
  logic [         SlotW-1:0] r_slot;
  logic                      r_poison;
  logic [       IdCount-1:0] rd_id_busy;

  // AR register
  assign ar_free = !ar_valid_q || media_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load;
    end
  end

  // The media ID is the low line bits, so ops on one line keep their order. A
  // scrub read has no slot and is numbered by its entry after the slots instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_id_q   <= '0;
      ar_node_q <= '0;
    end else if (ar_load) begin
      ar_id_q <= side_ar_line[MEDIA_ID_WIDTH-1:0];
      ar_node_q <= ar_background ? NodeW'(READ_BUF_SLOTS) + NodeW'(ar_entry) :
                                   NodeW'(buf_disp_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_addr_q <= {side_ar_line, {LineOffsetW{1'b0}}};
    end
  end

  assign ar_handshake  = ar_valid_q && media_arready;
  assign media_arvalid = ar_valid_q;
  assign media_arid    = ar_id_q;
  assign media_araddr  = ar_addr_q;
  assign media_arlen   = '0;
  assign media_arsize  = SizeLine;
  assign media_arburst = BurstIncr;

  // Map slots to entries
  always_ff @(posedge clk) begin
    if (ar_load && !ar_background) begin
      slot_entry_q[buf_disp_slot] <= ar_entry;
    end
  end

  // Read order per ID
  lpc_linked_fifos #(
    .KEYS (IdCount),
    .NODES(ReadNodes)
  ) u_read_ids (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(ar_handshake),
    .push_key  (ar_id_q),
    .push_node (ar_node_q),
    .pop_valid (r_valid_q),
    .pop_key   (r_id_q),
    .pop_node  (r_node),
    .nonempty  (rd_id_busy)
  );

  // Accept R from the first cycle after reset. R pauses for one cycle when a
  // forwarded line waits for the read-buffer write port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= !buf_disp_r_hold;
    end
  end

  assign media_rready = r_ready_q;
  assign r_handshake  = media_rvalid && r_ready_q;

  // R register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_handshake;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_id_q    <= '0;
      r_error_q <= 1'b0;
      r_user_q  <= '0;
    end else if (r_handshake) begin
      r_id_q    <= media_rid;
      r_error_q <= media_rresp[RespError];
      r_user_q  <= media_ruser;
    end
  end

  always_ff @(posedge clk) begin
    if (r_handshake) begin
      r_data_q <= media_rdata;
    end
  end

  // Fill the read buffer and drop scrub data
  assign r_background          = (r_node >= NodeW'(READ_BUF_SLOTS));
  assign r_slot                = SlotW'(r_node);
  assign r_poison              = r_user_q[UserPoison] || r_error_q;
  assign disp_buf_rdata_valid  = r_valid_q && !r_background;
  assign disp_buf_rdata_slot   = r_slot;
  assign disp_buf_rdata        = r_data_q;
  assign disp_buf_rdata_poison = r_poison;

  // Read completions to the tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_valid_q <= 1'b0;
      rd_error_q      <= 1'b0;
      corrected_q     <= 1'b0;
    end else begin
      rd_done_valid_q <= r_valid_q;
      rd_error_q      <= r_valid_q && r_poison;
      corrected_q     <= r_valid_q && r_user_q[UserCorrected];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_entry_q <= '0;
    end else if (r_valid_q) begin
      rd_done_entry_q <= r_background ? EntryW'(r_node - NodeW'(READ_BUF_SLOTS)) :
                                        slot_entry_q[r_slot];
    end
  end

  assign read_disp_done_valid = rd_done_valid_q;
  assign read_disp_done_entry = rd_done_entry_q;
  assign read_disp_error      = rd_error_q;
  assign read_disp_corrected  = corrected_q;

  // Unused read-side bits
  logic unused_read;
  assign unused_read = media_rlast ^ media_rresp[0] ^ (^rd_id_busy);

endmodule
