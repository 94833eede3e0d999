// Media dispatch of a home slice

module lpc_media_dispatch
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS      = 4,
  parameter int unsigned HOME_ENTRIES   = 64,
  parameter int unsigned MEDIA_ID_WIDTH = 4,
  parameter int unsigned READ_BUF_SLOTS = 64,
  parameter int unsigned EXTENT_SHIFT   = 28,
  parameter int unsigned MEDIA_EXTENTS  = 256,
  localparam int unsigned AXI_ADDR_W    = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS),
  localparam int unsigned SlotW         = $clog2(READ_BUF_SLOTS),
  localparam int unsigned QueuedW       = $clog2(HOME_ENTRIES + 1)
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Home number for records
  input  logic                 [MediaW-1:0]   top_home_index,

  // Media ops from the pipeline
  input  logic                                pipe_disp_valid,
  input  disp_op_t                            pipe_disp,
  input  logic          [NUM_HOSTS-1:0][3:0]  regs_home_weight,

  // Completions to the tracker
  output logic                                disp_trk_rd_done_valid,
  output logic          [TrackerIndexW-1:0]   disp_trk_rd_done_entry,
  output logic                                disp_trk_wr_done_valid,
  output logic          [TrackerIndexW-1:0]   disp_trk_wr_done_entry,
  output logic                                disp_trk_wr_done_error,

  // Write-buffer read for W, data one cycle after the request
  output logic                                disp_buf_wread_valid,
  output logic          [TrackerIndexW-1:0]   disp_buf_wread_entry,
  input  logic          [DataW-1:0]           buf_disp_wread_data,
  input  logic          [MaskW-1:0]           buf_disp_wread_mask,

  // Read-buffer slot reservation at AR issue
  input  logic                                buf_disp_slot_valid,
  input  logic          [SlotW-1:0]           buf_disp_slot,
  input  logic          [NUM_HOSTS-1:0]       buf_disp_host_full,
  output logic                                disp_buf_slot_take,
  output logic          [HostW-1:0]           disp_buf_slot_host,
  output logic          [TagW-1:0]            disp_buf_slot_tag,
  output logic                                disp_buf_slot_background,

  // R data into the read buffer
  input  logic                                buf_disp_r_hold,
  output logic                                disp_buf_rdata_valid,
  output logic          [SlotW-1:0]           disp_buf_rdata_slot,
  output logic          [DataW-1:0]           disp_buf_rdata,
  output logic                                disp_buf_rdata_poison,

  // Ops waiting in the queues, for the load level
  output logic          [QueuedW-1:0]         disp_level_queued,

  // Media error records and corrected count
  output logic                                disp_ras_err_valid,
  output err_rec_t                            disp_ras_err,
  output logic                                disp_ras_drop,
  output logic                                home_regs_corrected,

  // Media AW
  output logic                                media_awvalid,
  input  logic                                media_awready,
  output logic          [MEDIA_ID_WIDTH-1:0]  media_awid,
  output logic          [AXI_ADDR_W-1:0]      media_awaddr,
  output logic          [7:0]                 media_awlen,
  output logic          [2:0]                 media_awsize,
  output logic          [1:0]                 media_awburst,

  // Media W
  output logic                                media_wvalid,
  input  logic                                media_wready,
  output logic          [DataW-1:0]           media_wdata,
  output logic          [MaskW-1:0]           media_wstrb,
  output logic                                media_wlast,
  output logic                                media_wuser,

  // Media B
  input  logic                                media_bvalid,
  output logic                                media_bready,
  input  logic          [MEDIA_ID_WIDTH-1:0]  media_bid,
  input  logic          [1:0]                 media_bresp,

  // Media AR
  output logic                                media_arvalid,
  input  logic                                media_arready,
  output logic          [MEDIA_ID_WIDTH-1:0]  media_arid,
  output logic          [AXI_ADDR_W-1:0]      media_araddr,
  output logic          [7:0]                 media_arlen,
  output logic          [2:0]                 media_arsize,
  output logic          [1:0]                 media_arburst,

  // Media R
  input  logic                                media_rvalid,
  output logic                                media_rready,
  input  logic          [MEDIA_ID_WIDTH-1:0]  media_rid,
  input  logic          [DataW-1:0]           media_rdata,
  input  logic          [1:0]                 media_rresp,
  input  logic                                media_rlast,
  input  logic          [1:0]                 media_ruser
);

  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES);
  localparam int unsigned ClassW       = $clog2(NUM_HOSTS + 1);
  localparam int unsigned IdCount      = 1 << MEDIA_ID_WIDTH;
  localparam int unsigned CountW       = EntryW + 1;
  localparam int unsigned WLevelW      = 2;
  localparam int unsigned WUsedW       = 3;
  localparam int unsigned WBeatW       = 1 + MaskW + DataW;
  localparam int unsigned RecordDepth  = 4;
  localparam int unsigned RecordPtrW   = $clog2(RecordDepth);
  localparam int unsigned RecordLevelW = $clog2(RecordDepth + 1);
  localparam logic [1:0]  BurstIncr    = 2'b01;
  localparam logic [2:0]  SizeLine     = 3'd6;

  typedef struct packed {
    logic [HostW-1:0]      host;
    logic [TagW-1:0]       tag;
    logic [LocalLineW-1:0] line;
    logic                  poison;
    logic                  background;
  } side_t;

  // Byte address on the media port
  function automatic logic [AXI_ADDR_W-1:0] media_address(logic [LocalLineW-1:0] line);
    return AXI_ADDR_W'({line, {LineOffsetW{1'b0}}});
  endfunction

  // Error record of a media response
  function automatic err_rec_t media_record(err_type_e kind, logic [HostW-1:0] host,
                                            logic [TagW-1:0] tag, logic [LocalLineW-1:0] line,
                                            logic background);
    err_rec_t record;
    record.source = (background && (kind == ERR_MEDIA_POISON)) ? SRC_SCRUB : SRC_MEDIA;
    record.kind   = (background && (kind == ERR_MEDIA_POISON)) ? ERR_SCRUB_POISON : kind;
    record.host   = host;
    record.tag    = tag;
    record.port   = top_home_index;
    record.addr   = HpaW'({line, {LineOffsetW{1'b0}}});
    return record;
  endfunction

  side_t                     side_q [HOME_ENTRIES];
  logic [EntryW-1:0]         slot_entry_q [READ_BUF_SLOTS];

  logic [EntryW-1:0]         disp_entry;
  side_t                     disp_side;
  logic [ClassW-1:0]         disp_class;

  logic                      rd_push;
  logic                      rd_bypass;
  logic                      rq_pick_valid;
  logic [EntryW-1:0]         rq_pick_entry;
  logic                      rq_empty;
  logic                      ar_free;
  logic                      ar_from_queue;
  logic                      ar_load;
  logic [EntryW-1:0]         ar_entry;
  side_t                     ar_side;
  logic                      ar_valid_q;
  logic [MEDIA_ID_WIDTH-1:0] ar_id_q;
  logic [AXI_ADDR_W-1:0]     ar_addr_q;
  logic [SlotW-1:0]          ar_slot_q;
  logic                      ar_handshake;

  logic                      wr_push;
  logic                      wq_pick_valid;
  logic [EntryW-1:0]         wq_pick_entry;
  logic                      unused_wq_empty;
  side_t                     aw_side;
  logic                      aw_free;
  logic                      aw_load;
  logic                      aw_valid_q;
  logic [MEDIA_ID_WIDTH-1:0] aw_id_q;
  logic [AXI_ADDR_W-1:0]     aw_addr_q;
  logic [EntryW-1:0]         aw_entry_q;
  logic                      aw_handshake;

  logic                      w_inflight_q;
  logic                      w_inflight_poison_q;
  logic                      w_pop;
  logic [WLevelW-1:0]        w_level;
  logic [WUsedW-1:0]         w_used;
  logic                      w_room;
  logic                      w_empty;
  logic                      unused_w_full;
  logic [WBeatW-1:0]         w_head;

  logic                      r_ready_q;
  logic                      r_handshake;
  logic                      r_valid_q;
  logic [MEDIA_ID_WIDTH-1:0] r_id_q;
  logic [DataW-1:0]          r_data_q;
  logic                      r_error_q;
  logic [1:0]                r_user_q;
  logic [SlotW-1:0]          r_slot;
  logic                      r_poison;
  logic [IdCount-1:0]        rd_id_busy;

  logic                      b_ready_q;
  logic                      b_handshake;
  logic                      b_valid_q;
  logic [MEDIA_ID_WIDTH-1:0] b_id_q;
  logic                      b_error_q;
  logic [EntryW-1:0]         b_entry;
  logic [IdCount-1:0]        wr_id_busy;

  logic                      rd_done_valid_q;
  logic [EntryW-1:0]         rd_done_entry_q;
  logic                      rd_error_q;
  logic                      corrected_q;
  logic                      wr_done_valid_q;
  logic [EntryW-1:0]         wr_done_entry_q;
  logic                      wr_done_error_q;

  side_t                     rd_side;
  side_t                     wr_side;
  err_rec_t                  rd_record;
  err_rec_t                  wr_record;
  logic                      wr_error;
  logic                      err_valid_q;
  err_rec_t                  err_q;
  err_rec_t                  record_q [RecordDepth];
  logic [RecordLevelW-1:0]   record_level_q;
  logic [RecordPtrW-1:0]     record_head_q;
  logic [RecordPtrW-1:0]     record_tail_q;
  logic [1:0]                record_push;
  logic [1:0]                record_keep;
  logic                      record_pop;
  logic                      record_drop_q;

  logic [CountW-1:0]         queued_q;
  logic                      disp_host_ready;

  // Split the incoming op
  assign disp_entry            = pipe_disp.entry[EntryW-1:0];
  assign disp_side.host        = pipe_disp.host;
  assign disp_side.tag         = pipe_disp.tag;
  assign disp_side.line        = pipe_disp.line;
  assign disp_side.poison      = pipe_disp.poison;
  assign disp_side.background  = pipe_disp.background;
  assign disp_class            = pipe_disp.background ? ClassW'(NUM_HOSTS)
                                                      : ClassW'(pipe_disp.host);

  if (EntryW < TrackerIndexW) begin : g_entry_high
    // Entry bits above the home's range are zero by definition
    logic unused_entry_high;
    assign unused_entry_high = ^pipe_disp.entry[TrackerIndexW-1:EntryW];
  end

  // Record each op beside its tracker entry
  always_ff @(posedge clk) begin
    if (pipe_disp_valid) begin
      side_q[disp_entry] <= disp_side;
    end
  end

  // Read queues, a host at its read-buffer quota waits in its queue
  assign ar_free         = !ar_valid_q || media_arready;
  always_comb begin
    disp_host_ready = 1'b1;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (!pipe_disp.background && (pipe_disp.host == HostW'(h)) && buf_disp_host_full[h]) begin
        disp_host_ready = 1'b0;
      end
    end
  end

  assign rd_bypass       = pipe_disp_valid && !pipe_disp.write && rq_empty && ar_free &&
                           buf_disp_slot_valid && disp_host_ready;
  assign rd_push       = pipe_disp_valid && !pipe_disp.write && !rd_bypass;
  assign ar_from_queue = rq_pick_valid && ar_free && buf_disp_slot_valid;
  assign ar_load       = rd_bypass || ar_from_queue;

  lpc_media_queues #(
    .NUM_HOSTS   (NUM_HOSTS),
    .HOME_ENTRIES(HOME_ENTRIES)
  ) u_read_queues (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_home_weight(regs_home_weight),
    .host_ready      (~buf_disp_host_full),
    .push_valid      (rd_push),
    .push_class      (disp_class),
    .push_entry      (disp_entry),
    .pick_valid      (rq_pick_valid),
    .pick_entry      (rq_pick_entry),
    .pick_take       (ar_from_queue),
    .bypass_take     (rd_bypass),
    .bypass_class    (disp_class),
    .empty           (rq_empty)
  );

  // Select the AR source, the bypass runs only while every read queue is empty.
  // The media ID is the low line bits, so ops on one line keep their order.
  assign ar_entry = rd_bypass ? disp_entry : rq_pick_entry;
  assign ar_side  = rd_bypass ? disp_side : side_q[rq_pick_entry];

  // AR register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_id_q   <= ar_side.line[MEDIA_ID_WIDTH-1:0];
      ar_addr_q <= media_address(ar_side.line);
      ar_slot_q <= buf_disp_slot;
    end
  end

  assign ar_handshake  = ar_valid_q && media_arready;
  assign media_arvalid = ar_valid_q;
  assign media_arid    = ar_id_q;
  assign media_araddr  = ar_addr_q;
  assign media_arlen   = 8'd0;
  assign media_arsize  = SizeLine;
  assign media_arburst = BurstIncr;

  // Reserve the read-buffer slot with the AR
  assign disp_buf_slot_take       = ar_load;
  assign disp_buf_slot_host       = ar_side.host;
  assign disp_buf_slot_tag        = ar_side.tag;
  assign disp_buf_slot_background = ar_side.background;

  always_ff @(posedge clk) begin
    if (ar_load) begin
      slot_entry_q[buf_disp_slot] <= ar_entry;
    end
  end

  // Read order per ID
  lpc_linked_fifos #(
    .KEYS (IdCount),
    .NODES(READ_BUF_SLOTS)
  ) u_read_ids (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(ar_handshake),
    .push_key  (ar_id_q),
    .push_node (ar_slot_q),
    .pop_valid (r_valid_q),
    .pop_key   (r_id_q),
    .pop_node  (r_slot),
    .nonempty  (rd_id_busy)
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
    .pick_take       (aw_load),
    .bypass_take     (1'b0),
    .bypass_class    (disp_class),
    .empty           (unused_wq_empty)
  );

  // Issue AW and the write-buffer read together while W has room
  assign aw_side  = side_q[wq_pick_entry];
  assign aw_free  = !aw_valid_q || media_awready;
  assign w_pop    = media_wvalid && media_wready;
  assign w_used   = WUsedW'(w_level) + WUsedW'(w_inflight_q) - WUsedW'(w_pop);
  assign w_room   = (w_used < WUsedW'(2));
  assign aw_load  = wq_pick_valid && aw_free && w_room;

  assign disp_buf_wread_valid = aw_load;
  assign disp_buf_wread_entry = TrackerIndexW'(wq_pick_entry);

  // AW register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_id_q    <= aw_side.line[MEDIA_ID_WIDTH-1:0];
      aw_addr_q  <= media_address(aw_side.line);
      aw_entry_q <= wq_pick_entry;
    end
  end

  assign aw_handshake  = aw_valid_q && media_awready;
  assign media_awvalid = aw_valid_q;
  assign media_awid    = aw_id_q;
  assign media_awaddr  = aw_addr_q;
  assign media_awlen   = 8'd0;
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
      w_inflight_poison_q <= aw_side.poison;
    end
  end

  lpc_fifo #(
    .WIDTH(WBeatW),
    .DEPTH(2)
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

  // Accept R and B from the first cycle after reset. R pauses for one cycle
  // when a forwarded line waits for the read-buffer write port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready_q <= 1'b0;
      b_ready_q <= 1'b0;
    end else begin
      r_ready_q <= !buf_disp_r_hold;
      b_ready_q <= 1'b1;
    end
  end

  assign media_rready = r_ready_q;
  assign media_bready = b_ready_q;
  assign r_handshake  = media_rvalid && r_ready_q;
  assign b_handshake  = media_bvalid && b_ready_q;

  // R register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_handshake;
    end
  end

  always_ff @(posedge clk) begin
    if (r_handshake) begin
      r_id_q   <= media_rid;
      r_data_q <= media_rdata;
      r_error_q <= media_rresp[1];
      r_user_q <= media_ruser;
    end
  end

  // Map R to its slot and fill the read buffer
  assign r_poison              = r_user_q[0] || r_error_q;
  assign disp_buf_rdata_valid  = r_valid_q;
  assign disp_buf_rdata_slot   = r_slot;
  assign disp_buf_rdata        = r_data_q;
  assign disp_buf_rdata_poison = r_poison;

  // B register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_handshake;
    end
  end

  always_ff @(posedge clk) begin
    if (b_handshake) begin
      b_id_q   <= media_bid;
      b_error_q <= media_bresp[1];
    end
  end

  // Completions to the tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_valid_q <= 1'b0;
      rd_error_q      <= 1'b0;
      corrected_q     <= 1'b0;
      wr_done_valid_q <= 1'b0;
      wr_done_error_q <= 1'b0;
    end else begin
      rd_done_valid_q <= r_valid_q;
      rd_error_q      <= r_valid_q && r_poison;
      corrected_q     <= r_valid_q && r_user_q[1];
      wr_done_valid_q <= b_valid_q;
      wr_done_error_q <= b_valid_q && b_error_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      rd_done_entry_q <= slot_entry_q[r_slot];
    end
    if (b_valid_q) begin
      wr_done_entry_q <= b_entry;
    end
  end

  assign disp_trk_rd_done_valid = rd_done_valid_q;
  assign disp_trk_rd_done_entry = TrackerIndexW'(rd_done_entry_q);
  assign disp_trk_wr_done_valid = wr_done_valid_q;
  assign disp_trk_wr_done_entry = TrackerIndexW'(wr_done_entry_q);
  assign disp_trk_wr_done_error = wr_done_error_q;
  assign home_regs_corrected    = corrected_q;

  // Build error records while the entries are still live
  assign rd_side   = side_q[rd_done_entry_q];
  assign wr_side   = side_q[wr_done_entry_q];
  assign rd_record = media_record(ERR_MEDIA_POISON, rd_side.host, rd_side.tag, rd_side.line,
                                  rd_side.background);
  assign wr_record = media_record(ERR_MEDIA_WRITE, wr_side.host, wr_side.tag, wr_side.line,
                                  wr_side.background);
  assign wr_error  = wr_done_valid_q && wr_done_error_q;

  // Queue records from R and B, two can arrive in one cycle. A full queue pops one
  // record in that cycle, so it has room for the R record and drops only the B record.
  assign record_push = {wr_error, rd_error_q};
  assign record_pop  = (record_level_q != '0);
  assign record_keep = {record_push[1] && !(record_push[0] &&
                                            record_level_q == RecordLevelW'(RecordDepth)),
                        record_push[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_level_q <= '0;
      record_head_q  <= '0;
      record_tail_q  <= '0;
    end else begin
      record_level_q <= record_level_q + RecordLevelW'(record_keep[0]) +
                        RecordLevelW'(record_keep[1]) - RecordLevelW'(record_pop);
      record_head_q  <= record_head_q + RecordPtrW'(record_pop);
      record_tail_q  <= record_tail_q + RecordPtrW'(record_keep[0]) +
                        RecordPtrW'(record_keep[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (record_keep[0]) begin
      record_q[record_tail_q] <= rd_record;
    end
    if (record_keep[1]) begin
      record_q[record_tail_q + RecordPtrW'(record_keep[0])] <= wr_record;
    end
  end

  // Send one record per cycle from a register, and count a lost one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q   <= 1'b0;
      record_drop_q <= 1'b0;
    end else begin
      err_valid_q   <= record_pop;
      record_drop_q <= record_push[1] && !record_keep[1];
    end
  end

  always_ff @(posedge clk) begin
    if (record_pop) begin
      err_q <= record_q[record_head_q];
    end
  end

  assign disp_ras_err_valid = err_valid_q;
  assign disp_ras_err       = err_q;
  assign disp_ras_drop      = record_drop_q;

  // Count queued ops for the load level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + CountW'(rd_push || wr_push) - CountW'(ar_from_queue) -
                  CountW'(aw_load);
    end
  end

  assign disp_level_queued = QueuedW'(queued_q);

  // Fields left unused on purpose: RLAST is always set on single-beat bursts, OKAY and
  // EXOKAY both count as success, and the busy vectors only feed the checker
  logic unused_media;
  assign unused_media = media_rlast ^ media_rresp[0] ^ media_bresp[0] ^ (^rd_id_busy) ^
                        (^wr_id_busy) ^ unused_w_full ^ unused_wq_empty ^ ar_side.poison ^
                        aw_side.host[0] ^ (^aw_side.tag) ^ aw_side.background ^
                        (^aw_side.line) ^ (^rd_side.poison) ^ wr_side.poison;

endmodule
