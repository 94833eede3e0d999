// Media dispatch checker

module lpc_media_dispatch_chk
  import lpc_pkg::*;
#(
  parameter int unsigned HOME_ENTRIES   = 64,
  parameter int unsigned MEDIA_ID_WIDTH = 4,
  parameter int unsigned READ_BUF_SLOTS = 64,
  parameter int unsigned AXI_ADDR_W     = 36,
  localparam int unsigned IdCount       = 1 << MEDIA_ID_WIDTH,
  localparam int unsigned ReadCountW    = $clog2(READ_BUF_SLOTS + HOME_ENTRIES + 1),
  localparam int unsigned WriteCountW   = $clog2(HOME_ENTRIES + 1),
  localparam int unsigned EntryW        = $clog2(HOME_ENTRIES),
  localparam int unsigned SlotW         = $clog2(READ_BUF_SLOTS)
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      pipe_disp_valid,
  input disp_op_t                  pipe_disp,
  input logic                      media_awvalid,
  input logic                      media_awready,
  input logic [MEDIA_ID_WIDTH-1:0] media_awid,
  input logic [AXI_ADDR_W-1:0]     media_awaddr,
  input logic [7:0]                media_awlen,
  input logic [2:0]                media_awsize,
  input logic [1:0]                media_awburst,
  input logic                      media_wvalid,
  input logic                      media_wready,
  input logic [DataW-1:0]          media_wdata,
  input logic [MaskW-1:0]          media_wstrb,
  input logic                      media_wlast,
  input logic                      media_wuser,
  input logic                      media_bready,
  input logic                      media_arvalid,
  input logic                      media_arready,
  input logic [MEDIA_ID_WIDTH-1:0] media_arid,
  input logic [AXI_ADDR_W-1:0]     media_araddr,
  input logic [7:0]                media_arlen,
  input logic [2:0]                media_arsize,
  input logic [1:0]                media_arburst,
  input logic                      media_rready,
  input logic                      r_valid_q,
  input logic [MEDIA_ID_WIDTH-1:0] r_id_q,
  input logic                      b_valid_q,
  input logic [MEDIA_ID_WIDTH-1:0] b_id_q,
  input logic [IdCount-1:0]        rd_id_busy,
  input logic [IdCount-1:0]        wr_id_busy,
  input logic                      buf_disp_slot_valid,
  input logic                      disp_buf_slot_take,
  input logic                      ar_load,
  input logic                      ar_background,
  input logic                      side_ar_background,
  input logic                      r_background,
  input logic                      disp_buf_rdata_valid,
  input logic [EntryW-1:0]         ar_entry,
  input logic [SlotW-1:0]          buf_disp_slot,
  input logic [SlotW-1:0]          disp_buf_rdata_slot,
  input logic                      read_disp_done_valid,
  input logic [EntryW-1:0]         read_disp_done_entry,
  input logic [2:0]                record_level_q
);

  typedef struct {
    bit          background;
    int unsigned slot;
    int unsigned entry;
  } read_record_t;

  logic [ReadCountW-1:0]  read_count_q [IdCount];
  logic [WriteCountW-1:0] write_count_q [IdCount];
  logic [ReadCountW-1:0]  reads_total_q;
  read_record_t           ar_record_q;
  read_record_t           read_q [IdCount][$];
  bit                     done_due_q;
  int unsigned            done_entry_q;

  // Skip the first edge, before which an asynchronous reset may not have been seen
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Nothing moves in reset
  a_reset_quiet : assert property (@(posedge clk)
    started_q && !rst_n |-> !media_arvalid && !media_awvalid && !media_wvalid &&
                            !media_rready && !media_bready)
  else $error("%m: media port active in reset");

  // AXI4 valid and payload hold
  a_ar_stable : assert property (@(posedge clk) disable iff (!rst_n)
    media_arvalid && !media_arready |=> media_arvalid && $stable(media_arid) &&
    $stable(media_araddr) && $stable(media_arlen) && $stable(media_arsize) &&
    $stable(media_arburst))
  else $error("%m: AR dropped or changed before ready");

  a_aw_stable : assert property (@(posedge clk) disable iff (!rst_n)
    media_awvalid && !media_awready |=> media_awvalid && $stable(media_awid) &&
    $stable(media_awaddr) && $stable(media_awlen) && $stable(media_awsize) &&
    $stable(media_awburst))
  else $error("%m: AW dropped or changed before ready");

  a_w_stable : assert property (@(posedge clk) disable iff (!rst_n)
    media_wvalid && !media_wready |=> media_wvalid && $stable(media_wdata) &&
    $stable(media_wstrb) && $stable(media_wlast) && $stable(media_wuser))
  else $error("%m: W dropped or changed before ready");

  // Single-beat line bursts
  a_ar_burst : assert property (@(posedge clk) disable iff (!rst_n)
    media_arvalid |-> media_arlen == 8'd0 && media_arsize == 3'd6 && media_arburst == 2'b01 &&
    media_araddr[LineOffsetW-1:0] == '0)
  else $error("%m: AR is not one aligned line");

  a_aw_burst : assert property (@(posedge clk) disable iff (!rst_n)
    media_awvalid |-> media_awlen == 8'd0 && media_awsize == 3'd6 && media_awburst == 2'b01 &&
    media_awaddr[LineOffsetW-1:0] == '0)
  else $error("%m: AW is not one aligned line");

  a_w_last : assert property (@(posedge clk) disable iff (!rst_n) media_wvalid |-> media_wlast)
  else $error("%m: W without WLAST");

  // Entry of this home
  a_disp_entry : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_disp_valid |-> 32'(pipe_disp.entry) < HOME_ENTRIES)
  else $error("%m: op entry %0d outside the home", pipe_disp.entry);

  // Slot only when free
  a_slot_free : assert property (@(posedge clk) disable iff (!rst_n)
    disp_buf_slot_take |-> buf_disp_slot_valid)
  else $error("%m: AR issued without a free read-buffer slot");

  // A host read takes a slot at AR and a scrub read never does
  a_ar_kind : assert property (@(posedge clk) disable iff (!rst_n)
    ar_load |-> ar_background == side_ar_background)
  else $error("%m: AR picked as background %0b, side table says %0b", ar_background,
              side_ar_background);

  a_ar_slot : assert property (@(posedge clk) disable iff (!rst_n)
    ar_load |-> disp_buf_slot_take == !ar_background)
  else $error("%m: AR of background %0b with slot take %0b", ar_background,
              disp_buf_slot_take);

  // Keep every read per ID, so each R is known as host or scrub and fills the
  // slot and completes the entry of the read it answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_record_q <= '{default: 0};
      done_due_q  <= 1'b0;
      for (int unsigned i = 0; i < IdCount; i++) begin
        read_q[i].delete();
      end
    end else begin
      if (media_arvalid && media_arready) begin
        read_q[media_arid].push_back(ar_record_q);
      end
      if (ar_load) begin
        ar_record_q <= '{ar_background, 32'(buf_disp_slot), 32'(ar_entry)};
      end
      done_due_q <= 1'b0;
      if (r_valid_q && (read_q[r_id_q].size() != 0)) begin
        a_r_kind : assert (r_background == read_q[r_id_q][0].background &&
                           disp_buf_rdata_valid == !read_q[r_id_q][0].background)
        else $error("%m: R on ID %0d of a %s read taken as background %0b, buffer write %0b",
                    r_id_q, read_q[r_id_q][0].background ? "scrub" : "host", r_background,
                    disp_buf_rdata_valid);
        a_r_slot : assert (read_q[r_id_q][0].background ||
                           (32'(disp_buf_rdata_slot) == read_q[r_id_q][0].slot))
        else $error("%m: R on ID %0d fills slot %0d, its read holds slot %0d", r_id_q,
                    disp_buf_rdata_slot, read_q[r_id_q][0].slot);
        done_due_q   <= 1'b1;
        done_entry_q <= read_q[r_id_q][0].entry;
        void'(read_q[r_id_q].pop_front());
      end
    end
  end

  // Read done after its R
  a_r_done : assert property (@(posedge clk) disable iff (!rst_n)
    read_disp_done_valid == done_due_q && (!done_due_q || 32'(read_disp_done_entry) == done_entry_q))
  else $error("%m: read completion %0b for entry %0d, due %0b for entry %0d", read_disp_done_valid,
              read_disp_done_entry, done_due_q, done_entry_q);

  // Per-ID order shadow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_total_q <= '0;
      for (int unsigned i = 0; i < IdCount; i++) begin
        read_count_q[i]  <= '0;
        write_count_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < IdCount; i++) begin
        read_count_q[i] <= read_count_q[i] +
                           ReadCountW'(media_arvalid && media_arready &&
                                       (media_arid == MEDIA_ID_WIDTH'(i))) -
                           ReadCountW'(r_valid_q && (r_id_q == MEDIA_ID_WIDTH'(i)));
        write_count_q[i] <= write_count_q[i] +
                            WriteCountW'(media_awvalid && media_awready &&
                                         (media_awid == MEDIA_ID_WIDTH'(i))) -
                            WriteCountW'(b_valid_q && (b_id_q == MEDIA_ID_WIDTH'(i)));
      end
      reads_total_q <= reads_total_q + ReadCountW'(media_arvalid && media_arready &&
                                                   !ar_record_q.background) -
                       ReadCountW'(r_valid_q && !r_background);
    end
  end

  // Responses on busy IDs only
  a_r_id_known : assert property (@(posedge clk) disable iff (!rst_n)
    r_valid_q |-> rd_id_busy[r_id_q] && read_count_q[r_id_q] != '0)
  else $error("%m: R on ID %0d with no read outstanding", r_id_q);

  a_b_id_known : assert property (@(posedge clk) disable iff (!rst_n)
    b_valid_q |-> wr_id_busy[b_id_q] && write_count_q[b_id_q] != '0)
  else $error("%m: B on ID %0d with no write outstanding", b_id_q);

  // Order tables match counts
  for (genvar i = 0; i < IdCount; i++) begin : g_id
    a_read_table : assert property (@(posedge clk) disable iff (!rst_n)
      rd_id_busy[i] == (read_count_q[i] != '0))
    else $error("%m: read order table of ID %0d disagrees with %0d reads", i, read_count_q[i]);

    a_write_table : assert property (@(posedge clk) disable iff (!rst_n)
      wr_id_busy[i] == (write_count_q[i] != '0))
    else $error("%m: write order table of ID %0d disagrees with %0d writes", i,
                write_count_q[i]);
  end

  // Host reads in flight never exceed the read buffer
  a_reads_bound : assert property (@(posedge clk) disable iff (!rst_n)
    reads_total_q <= ReadCountW'(READ_BUF_SLOTS))
  else $error("%m: %0d host reads in flight", reads_total_q);

  // The error record queue never overflows
  a_record_room : assert property (@(posedge clk) disable iff (!rst_n) record_level_q <= 3'd4)
  else $error("%m: error record queue overflow");

endmodule
