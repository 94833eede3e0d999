// Home data buffers

module lpc_data_buf
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS      = 4,
  parameter  int unsigned HOME_ENTRIES   = 64,
  parameter  int unsigned READ_BUF_SLOTS = 64,
  localparam int unsigned SlotW          = $clog2(READ_BUF_SLOTS)
) (
  input logic clk,
  input logic rst_n,

  // Write-buffer fill from the pipeline
  input logic                     pipe_wbuf_valid,
  input logic [TrackerIndexW-1:0] pipe_wbuf_entry,
  input logic [        DataW-1:0] pipe_wbuf_data,
  input logic [        MaskW-1:0] pipe_wbuf_mask,

  // Write-buffer read for W
  input  logic                     disp_buf_wread_valid,
  input  logic [TrackerIndexW-1:0] disp_buf_wread_entry,
  output logic [        DataW-1:0] buf_disp_wread_data,
  output logic [        MaskW-1:0] buf_disp_wread_mask,

  // Forward copies
  input  logic                        trk_fwd_valid,
  input  fwd_op_t                     trk_fwd,
  output logic    [    NUM_HOSTS-1:0] buf_trk_fwd_room,
  output logic                        buf_trk_fwd_done_valid,
  output logic    [TrackerIndexW-1:0] buf_trk_fwd_done_entry,

  // Slot reservation at AR
  output logic             buf_disp_slot_valid,
  output logic [SlotW-1:0] buf_disp_slot,
  input  logic             disp_buf_slot_take,
  input  logic [HostW-1:0] disp_buf_slot_host,
  input  logic [ TagW-1:0] disp_buf_slot_tag,

  // Slots given back
  output logic [NUM_HOSTS-1:0] buf_rquota_fill_free,
  output logic [NUM_HOSTS-1:0] buf_rquota_read_free,

  // R data into the buffer
  output logic             buf_disp_r_hold,
  input  logic             disp_buf_rdata_valid,
  input  logic [SlotW-1:0] disp_buf_rdata_slot,
  input  logic [DataW-1:0] disp_buf_rdata,
  input  logic             disp_buf_rdata_poison,

  // Filled slot and bypass data
  output logic             buf_rsp_fill_valid,
  output logic [SlotW-1:0] buf_rsp_fill_slot,
  output logic [HostW-1:0] buf_rsp_fill_host,
  output logic [ TagW-1:0] buf_rsp_fill_tag,
  output logic             buf_rsp_fill_poison,
  output logic [DataW-1:0] buf_rsp_fill_data,
  input  logic             rsp_buf_fill_bypass,

  // Read-buffer read for DRS
  input  logic             rsp_buf_rread_valid,
  input  logic [SlotW-1:0] rsp_buf_rread_slot,
  output logic [DataW-1:0] buf_rsp_rread_data,
  output logic [ TagW-1:0] buf_rsp_rread_tag,
  output logic             buf_rsp_rread_poison
);

  localparam int unsigned EntryW = $clog2(HOME_ENTRIES);
  localparam int unsigned CountW = $clog2(READ_BUF_SLOTS + 1);
  localparam int unsigned WbufW = MaskW + DataW;
  localparam int unsigned FwdDepth = 4;
  localparam int unsigned FwdLevelW = $clog2(FwdDepth + 1);

  logic                      wbuf_rd_en;
  logic [        EntryW-1:0] wbuf_rd_addr;
  logic [         WbufW-1:0] wbuf_rd_data;
  logic                      fwd_read;
  logic                      fwd_done_valid_q;
  logic [ TrackerIndexW-1:0] fwd_done_entry_q;

  // Forward copy
  logic [ TrackerIndexW-1:0] fwd_head_source;
  logic [         SlotW-1:0] fwd_head_slot;
  logic                      fwd_empty;
  logic                      unused_fwd_full;
  logic [     FwdLevelW-1:0] fwd_level;
  logic [     FwdLevelW-1:0] fwd_level_next;
  logic                      copy_read_q;
  logic [         SlotW-1:0] copy_read_slot_q;
  logic                      copy_hold_q;
  logic [         SlotW-1:0] copy_slot_q;
  logic [         DataW-1:0] copy_data_q;
  logic                      copy_write;

  // Slot take
  logic                      slot_take;
  logic                      slot_room;
  logic                      fwd_room_queue;
  logic                      fwd_room_q;
  logic [        CountW-1:0] used_next;

  // Read-buffer write and fill
  logic                      fill_any;
  logic [         SlotW-1:0] fill_slot;

  logic [READ_BUF_SLOTS-1:0] slot_free_q;
  logic [READ_BUF_SLOTS-1:0] slot_free_next;
  logic [READ_BUF_SLOTS-1:0] slot_lowest;
  logic [READ_BUF_SLOTS-1:0] slot_free_below;
  logic [READ_BUF_SLOTS-1:0] slot_taken_mask;
  logic [READ_BUF_SLOTS-1:0] slot_free_after;
  logic [READ_BUF_SLOTS-1:0] slot_after_below;
  logic [READ_BUF_SLOTS-1:0] slot_after_lowest;
  logic [         SlotW-1:0] slot_after_pick;
  logic [         SlotW-1:0] slot_pick;
  logic [         SlotW-1:0] slot_pick_q;
  logic                      slot_valid_q;
  logic [         HostW-1:0] slot_host_q       [READ_BUF_SLOTS];
  logic [          TagW-1:0] slot_tag_q        [READ_BUF_SLOTS];
  logic [READ_BUF_SLOTS-1:0] slot_poison_q;
  logic                      fill_release;
  logic [        CountW-1:0] used_q;
  logic                      fill_free_q;
  logic [         HostW-1:0] fill_free_host_q;
  logic                      rread_free_q;
  logic [         HostW-1:0] rread_free_host_q;
  logic [          TagW-1:0] rread_tag_q;
  logic                      rread_poison_q;

  // Write buffer
  // W reads come first and forward copies take idle cycles. Only one copy is in
  // flight, so the holding register is always free for it.
  assign fwd_read     = !fwd_empty && !disp_buf_wread_valid && !copy_read_q &&
                        (!copy_hold_q || copy_write);
  assign wbuf_rd_en = disp_buf_wread_valid || fwd_read;
  assign wbuf_rd_addr = disp_buf_wread_valid ? disp_buf_wread_entry[EntryW-1:0]
                                             : fwd_head_source[EntryW-1:0];

  // Both readers take the word in the cycle after the read, so it needs no hold.
  lpc_ram_1r1w #(
    .WIDTH    (WbufW),
    .DEPTH    (HOME_ENTRIES),
    .READ_HOLD(1'b0)
  ) u_write_ram (
    .clk    (clk),
    .wr_en  (pipe_wbuf_valid),
    .wr_addr(pipe_wbuf_entry[EntryW-1:0]),
    .wr_data({pipe_wbuf_mask, pipe_wbuf_data}),
    .rd_en  (wbuf_rd_en),
    .rd_addr(wbuf_rd_addr),
    .rd_data(wbuf_rd_data)
  );

  assign buf_disp_wread_data = wbuf_rd_data[DataW-1:0];
  assign buf_disp_wread_mask = wbuf_rd_data[DataW+:MaskW];

  if (EntryW < TrackerIndexW) begin : g_entry_high
    // Unused high entry bits
    logic unused_entry_high;
    assign unused_entry_high = (^pipe_wbuf_entry[TrackerIndexW-1:EntryW]) ^
                               (^disp_buf_wread_entry[TrackerIndexW-1:EntryW]) ^
                               (^trk_fwd.source[TrackerIndexW-1:EntryW]);
  end

  // Queue forwards with slots
  lpc_fifo #(
    .WIDTH(TrackerIndexW + SlotW),
    .DEPTH(FwdDepth)
  ) u_fwd_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (trk_fwd_valid),
    .push_data({trk_fwd.source, buf_disp_slot}),
    .pop      (fwd_read),
    .pop_data ({fwd_head_source, fwd_head_slot}),
    .full     (unused_fwd_full),
    .empty    (fwd_empty),
    .level    (fwd_level)
  );

  // Release the forwarding source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_done_valid_q <= 1'b0;
      copy_read_q      <= 1'b0;
      copy_hold_q      <= 1'b0;
    end else begin
      fwd_done_valid_q <= fwd_read;
      copy_read_q      <= fwd_read;
      if (copy_read_q) begin
        copy_hold_q <= 1'b1;
      end else if (copy_write) begin
        copy_hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_done_entry_q <= '0;
      copy_read_slot_q <= '0;
      copy_slot_q      <= '0;
    end else begin
      if (fwd_read) begin
        fwd_done_entry_q <= fwd_head_source;
        copy_read_slot_q <= fwd_head_slot;
      end
      if (copy_read_q) begin
        copy_slot_q <= copy_read_slot_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_read_q) begin
      copy_data_q <= wbuf_rd_data[DataW-1:0];
    end
  end

  // Write the copy in a cycle without R data. Holding R off in the cycle of the
  // write-buffer read leaves the R register empty one cycle after the copy is held.
  assign copy_write             = copy_hold_q && !disp_buf_rdata_valid;
  assign buf_disp_r_hold        = copy_read_q;

  assign buf_trk_fwd_done_valid = fwd_done_valid_q;
  assign buf_trk_fwd_done_entry = fwd_done_entry_q;

  // Register the lowest free slot for the next AR
  // Both candidates, with and without this cycle's take, come from registered state,
  // to keep the search off the AR and R paths. A freed slot is offered a cycle later.
  assign slot_taken_mask        = READ_BUF_SLOTS'(1) << slot_pick_q;
  assign slot_free_after        = slot_free_q & ~slot_taken_mask;

  always_comb begin
    slot_free_below  = slot_free_q << 1;
    slot_after_below = slot_free_after << 1;
    for (int unsigned shift = 1; shift < READ_BUF_SLOTS; shift = shift * 2) begin
      slot_free_below  = slot_free_below | (slot_free_below << shift);
      slot_after_below = slot_after_below | (slot_after_below << shift);
    end
  end

  assign slot_lowest       = slot_free_q & ~slot_free_below;
  assign slot_after_lowest = slot_free_after & ~slot_after_below;

  always_comb begin
    slot_pick       = '0;
    slot_after_pick = '0;
    for (int unsigned i = 0; i < READ_BUF_SLOTS; i++) begin
      slot_pick       = slot_pick | (slot_lowest[i] ? SlotW'(i) : '0);
      slot_after_pick = slot_after_pick | (slot_after_lowest[i] ? SlotW'(i) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b1;
      slot_pick_q  <= '0;
    end else if (slot_take) begin
      slot_valid_q <= (slot_free_after != '0);
      slot_pick_q  <= slot_after_pick;
    end else begin
      slot_valid_q <= (slot_free_q != '0);
      slot_pick_q  <= slot_pick;
    end
  end

  // Take the offered slot
  // A forward has the slot, and no AR can take it in that cycle.
  assign buf_disp_slot_valid = slot_valid_q && !trk_fwd_valid;
  assign buf_disp_slot       = slot_pick_q;
  assign slot_take           = disp_buf_slot_take || trk_fwd_valid;

  // Keep reserved slot fields
  // The host picks a response stage and a quota, so it is reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < READ_BUF_SLOTS; s++) begin
        slot_host_q[s] <= '0;
      end
    end else if (disp_buf_slot_take) begin
      slot_host_q[buf_disp_slot] <= disp_buf_slot_host;
    end else if (trk_fwd_valid) begin
      slot_host_q[buf_disp_slot] <= trk_fwd.host;
    end
  end

  always_ff @(posedge clk) begin
    if (disp_buf_slot_take) begin
      slot_tag_q[buf_disp_slot] <= disp_buf_slot_tag;
    end else if (trk_fwd_valid) begin
      slot_tag_q[buf_disp_slot] <= trk_fwd.tag;
    end
  end

  // Read buffer
  assign fill_any  = disp_buf_rdata_valid || copy_write;
  assign fill_slot = disp_buf_rdata_valid ? disp_buf_rdata_slot : copy_slot_q;

  // The DRS stage sends or registers the word in the cycle after the read.
  lpc_ram_1r1w #(
    .WIDTH    (DataW),
    .DEPTH    (READ_BUF_SLOTS),
    .READ_HOLD(1'b0)
  ) u_read_ram (
    .clk    (clk),
    .wr_en  (fill_any),
    .wr_addr(fill_slot),
    .wr_data(disp_buf_rdata_valid ? disp_buf_rdata : copy_data_q),
    .rd_en  (rsp_buf_rread_valid),
    .rd_addr(rsp_buf_rread_slot),
    .rd_data(buf_rsp_rread_data)
  );

  // Announce the fill
  assign buf_rsp_fill_valid  = fill_any;
  assign buf_rsp_fill_slot   = fill_slot;
  assign buf_rsp_fill_host   = slot_host_q[fill_slot];
  assign buf_rsp_fill_tag    = slot_tag_q[fill_slot];
  assign buf_rsp_fill_poison = disp_buf_rdata_valid && disp_buf_rdata_poison;
  assign buf_rsp_fill_data   = disp_buf_rdata_valid ? disp_buf_rdata : copy_data_q;
  assign fill_release        = fill_any && rsp_buf_fill_bypass;

  always_ff @(posedge clk) begin
    if (fill_any) begin
      slot_poison_q[fill_slot] <= buf_rsp_fill_poison;
    end
  end

  // Read tag and poison
  always_ff @(posedge clk) begin
    if (rsp_buf_rread_valid) begin
      rread_tag_q    <= slot_tag_q[rsp_buf_rread_slot];
      rread_poison_q <= slot_poison_q[rsp_buf_rread_slot];
    end
  end

  assign buf_rsp_rread_tag    = rread_tag_q;
  assign buf_rsp_rread_poison = rread_poison_q;

  // Reserve and release slots
  always_comb begin
    slot_free_next = slot_free_q;
    if (slot_take) begin
      slot_free_next[buf_disp_slot] = 1'b0;
    end
    if (fill_release) begin
      slot_free_next[fill_slot] = 1'b1;
    end
    if (rsp_buf_rread_valid) begin
      slot_free_next[rsp_buf_rread_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q <= '1;
      used_q      <= '0;
    end else if (slot_take || fill_release || rsp_buf_rread_valid) begin
      slot_free_q <= slot_free_next;
      used_q      <= used_next;
    end
  end

  assign used_next = used_q + CountW'(slot_take) - CountW'(fill_release) -
                     CountW'(rsp_buf_rread_valid);

  // Register freed slot owners
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_free_q  <= 1'b0;
      rread_free_q <= 1'b0;
    end else begin
      fill_free_q  <= fill_release;
      rread_free_q <= rsp_buf_rread_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_free_host_q  <= '0;
      rread_free_host_q <= '0;
    end else begin
      if (fill_release) begin
        fill_free_host_q <= buf_rsp_fill_host;
      end
      if (rsp_buf_rread_valid) begin
        rread_free_host_q <= slot_host_q[rsp_buf_rread_slot];
      end
    end
  end

  // Name hosts of freed slots
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assign buf_rquota_fill_free[h] = fill_free_q && (fill_free_host_q == HostW'(h));
    assign buf_rquota_read_free[h] = rread_free_q && (rread_free_host_q == HostW'(h));
  end

  // Offer forwards only with two free slots and two queue places left
  // The tracker decides on this flag one cycle before the take, and one more
  // take can land in between.
  assign slot_room      = ({1'b0, used_next} + (CountW + 1)'(2) <= (CountW + 1)'(READ_BUF_SLOTS));
  assign fwd_level_next = fwd_level + FwdLevelW'(trk_fwd_valid) - FwdLevelW'(fwd_read);
  assign fwd_room_queue = (fwd_level_next + FwdLevelW'(2) <= FwdLevelW'(FwdDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_room_q <= 1'b0;
    end else begin
      fwd_room_q <= slot_room && fwd_room_queue;
    end
  end

  assign buf_trk_fwd_room = {NUM_HOSTS{fwd_room_q}};

endmodule
