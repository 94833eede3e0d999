// Media read order proof

module lpc_media_read_formal
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES   = 2,
  parameter  int unsigned READ_BUF_SLOTS = 2,
  parameter  int unsigned MEDIA_ID_WIDTH = 1,
  localparam int unsigned EXTENT_SHIFT   = 7,
  localparam int unsigned MEDIA_EXTENTS  = 2,
  localparam int unsigned AXI_ADDR_W     = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS),
  localparam int unsigned MediaLineW     = AXI_ADDR_W - LineOffsetW,
  localparam int unsigned SlotW          = $clog2(READ_BUF_SLOTS),
  localparam int unsigned EntryW         = $clog2(HOME_ENTRIES),
  localparam int unsigned IdCount        = 1 << MEDIA_ID_WIDTH,
  localparam int unsigned CountW         = $clog2(READ_BUF_SLOTS + HOME_ENTRIES + 1)
) (
  input logic clk,
  input logic rst_n,

  input logic                      ar_load,
  input logic                      ar_background,
  input logic [        EntryW-1:0] ar_entry,
  input logic [    MediaLineW-1:0] side_ar_line,
  input logic [         SlotW-1:0] buf_disp_slot,
  input logic                      media_arready,
  input logic                      media_rvalid,
  input logic [MEDIA_ID_WIDTH-1:0] media_rid,
  input logic [      AxiRespW-1:0] media_rresp,
  input logic [    MediaUserW-1:0] media_ruser,
  input logic                      buf_disp_r_hold,
  input logic                      watch
);

  typedef enum logic [2:0] {
    WATCH_IDLE,
    WATCH_LOADED,
    WATCH_QUEUED,
    WATCH_POPPED,
    WATCH_DONE
  } watch_state_e;

  logic                      ar_free;
  logic                      media_arvalid;
  logic [MEDIA_ID_WIDTH-1:0] media_arid;
  logic [    AXI_ADDR_W-1:0] media_araddr;
  logic [       AxiLenW-1:0] media_arlen;
  logic [      AxiSizeW-1:0] media_arsize;
  logic [     AxiBurstW-1:0] media_arburst;
  logic                      media_rready;
  logic                      disp_buf_rdata_valid;
  logic [         SlotW-1:0] disp_buf_rdata_slot;
  logic [         DataW-1:0] disp_buf_rdata;
  logic                      disp_buf_rdata_poison;
  logic                      read_disp_done_valid;
  logic [        EntryW-1:0] read_disp_done_entry;
  logic                      read_disp_error;
  logic                      read_disp_corrected;

  lpc_media_read #(
    .HOME_ENTRIES  (HOME_ENTRIES),
    .MEDIA_ID_WIDTH(MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS(READ_BUF_SLOTS),
    .EXTENT_SHIFT  (EXTENT_SHIFT),
    .MEDIA_EXTENTS (MEDIA_EXTENTS)
  ) u_dut (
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
    .media_rdata          ('0),
    .media_rresp          (media_rresp),
    .media_rlast          (1'b1),
    .media_ruser          (media_ruser),
    .buf_disp_r_hold      (buf_disp_r_hold),
    .disp_buf_rdata_valid (disp_buf_rdata_valid),
    .disp_buf_rdata_slot  (disp_buf_rdata_slot),
    .disp_buf_rdata       (disp_buf_rdata),
    .disp_buf_rdata_poison(disp_buf_rdata_poison),
    .read_disp_done_valid      (read_disp_done_valid),
    .read_disp_done_entry      (read_disp_done_entry),
    .read_disp_error           (read_disp_error),
    .read_disp_corrected          (read_disp_corrected)
  );

  logic                                  first_q = 1'b1;
  logic [  HOME_ENTRIES-1:0]             entry_busy_q;
  logic [READ_BUF_SLOTS-1:0]             slot_busy_q;
  logic [       IdCount-1:0][CountW-1:0] media_out_q;
  logic [       IdCount-1:0][CountW-1:0] table_q;
  logic                                  ar_handshake;
  logic                                  r_handshake;
  logic                                  r_pop_q;
  logic [MEDIA_ID_WIDTH-1:0]             r_pop_id_q;

  assign ar_handshake = media_arvalid && media_arready;
  assign r_handshake  = media_rvalid && media_rready;

  // Reset, then run
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // Constrain loads and answers
  always_comb begin
    assume (!ar_load || ar_free);
    assume (!ar_load || ((32'(ar_entry) < HOME_ENTRIES) && !entry_busy_q[ar_entry]));
    assume (!ar_load || ar_background ||
            ((32'(buf_disp_slot) < READ_BUF_SLOTS) && !slot_busy_q[buf_disp_slot]));
    if (!first_q) begin
      assume (!media_rvalid || (media_out_q[media_rid] != '0));
    end
  end

  // Follow entries, slots and reads outstanding. An entry is busy until its
  // completion and a slot until its fill.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_busy_q <= '0;
      slot_busy_q  <= '0;
      media_out_q  <= '0;
      table_q      <= '0;
      r_pop_q      <= 1'b0;
      r_pop_id_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
        if (ar_load && (ar_entry == EntryW'(e))) begin
          entry_busy_q[e] <= 1'b1;
        end else if (read_disp_done_valid && (read_disp_done_entry == EntryW'(e))) begin
          entry_busy_q[e] <= 1'b0;
        end
      end
      for (int unsigned s = 0; s < READ_BUF_SLOTS; s++) begin
        if (ar_load && !ar_background && (buf_disp_slot == SlotW'(s))) begin
          slot_busy_q[s] <= 1'b1;
        end else if (disp_buf_rdata_valid && (disp_buf_rdata_slot == SlotW'(s))) begin
          slot_busy_q[s] <= 1'b0;
        end
      end
      for (int unsigned i = 0; i < IdCount; i++) begin
        media_out_q[i] <= media_out_q[i] +
                          CountW'(ar_handshake && (media_arid == MEDIA_ID_WIDTH'(i))) -
                          CountW'(r_handshake && (media_rid == MEDIA_ID_WIDTH'(i)));
        table_q[i] <= table_q[i] + CountW'(ar_handshake && (media_arid == MEDIA_ID_WIDTH'(i))) -
                      CountW'(r_pop_q && (r_pop_id_q == MEDIA_ID_WIDTH'(i)));
      end
      r_pop_q    <= r_handshake;
      r_pop_id_q <= media_rid;
    end
  end

  // Watch one read, chosen freely as it is loaded, and count the reads ahead
  // of it on its ID
  watch_state_e                      state_q;
  logic                              watched_background_q;
  logic         [        EntryW-1:0] watched_entry_q;
  logic         [         SlotW-1:0] watched_slot_q;
  logic         [MEDIA_ID_WIDTH-1:0] watched_id_q;
  logic         [        CountW-1:0] ahead_q;
  logic                              pop_on_watched_id;

  assign pop_on_watched_id = r_pop_q && (r_pop_id_q == watched_id_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q              <= WATCH_IDLE;
      watched_background_q <= 1'b0;
      watched_entry_q      <= '0;
      watched_slot_q       <= '0;
      watched_id_q         <= '0;
      ahead_q              <= '0;
    end else begin
      case (state_q)
        WATCH_IDLE: begin
          if (ar_load && watch) begin
            state_q              <= WATCH_LOADED;
            watched_background_q <= ar_background;
            watched_entry_q      <= ar_entry;
            watched_slot_q       <= buf_disp_slot;
            watched_id_q         <= side_ar_line[MEDIA_ID_WIDTH-1:0];
          end
        end
        WATCH_LOADED: begin
          if (ar_handshake) begin
            state_q <= WATCH_QUEUED;
            ahead_q <= table_q[watched_id_q] - CountW'(pop_on_watched_id);
          end
        end
        WATCH_QUEUED: begin
          if (pop_on_watched_id) begin
            if (ahead_q == '0) begin
              state_q <= WATCH_POPPED;
            end else begin
              ahead_q <= ahead_q - 1'b1;
            end
          end
        end
        WATCH_POPPED: begin
          state_q <= WATCH_DONE;
        end
        default: begin
        end
      endcase
    end
  end

  // The watched read leaves on its own ID, its R beat fills its own slot or,
  // for a scrub read, no slot, and its completion names its own entry
  always_comb begin
    if (rst_n) begin
      assert (!r_pop_q || (table_q[r_pop_id_q] != '0));
      if ((state_q == WATCH_LOADED) && ar_handshake) begin
        assert (media_arid == watched_id_q);
      end
      if ((state_q == WATCH_QUEUED) && pop_on_watched_id && (ahead_q == '0)) begin
        assert (disp_buf_rdata_valid == !watched_background_q);
        assert (watched_background_q || (disp_buf_rdata_slot == watched_slot_q));
      end
      if ((state_q == WATCH_QUEUED) && pop_on_watched_id && (ahead_q != '0)) begin
        assert (!(disp_buf_rdata_valid && !watched_background_q &&
                  (disp_buf_rdata_slot == watched_slot_q)));
      end
      if (state_q == WATCH_POPPED) begin
        assert (read_disp_done_valid && (read_disp_done_entry == watched_entry_q));
      end
      if ((state_q == WATCH_LOADED) || (state_q == WATCH_QUEUED)) begin
        assert (!(read_disp_done_valid && (read_disp_done_entry == watched_entry_q)));
      end
    end
  end

  // Unjudged fields
  logic unused_formal;
  assign unused_formal = ^{media_araddr, media_arlen, media_arsize, media_arburst, disp_buf_rdata,
                           disp_buf_rdata_poison, read_disp_error, read_disp_corrected, media_rresp,
                           media_ruser};

endmodule
