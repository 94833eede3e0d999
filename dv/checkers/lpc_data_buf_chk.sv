// Data buffer checker

module lpc_data_buf_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS      = 4,
  parameter int unsigned READ_BUF_SLOTS = 64,
  localparam int unsigned SlotW         = $clog2(READ_BUF_SLOTS),
  localparam int unsigned CountW        = $clog2(READ_BUF_SLOTS + 1)
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      pipe_wbuf_valid,
  input logic [TrackerIndexW-1:0]  wbuf_wr_entry,
  input logic                      wbuf_rd_en,
  input logic [TrackerIndexW-1:0]  wbuf_rd_entry,
  input logic                      disp_buf_wread_valid,
  input logic                      trk_fwd_valid,
  input fwd_op_t                   trk_fwd,
  input logic                      fwd_read,
  input logic [TrackerIndexW-1:0]  fwd_head_source,
  input logic [NUM_HOSTS-1:0]      buf_trk_fwd_room,
  input logic                      buf_trk_fwd_done_valid,
  input logic [TrackerIndexW-1:0]  buf_trk_fwd_done_entry,
  input logic                      buf_disp_slot_valid,
  input logic [SlotW-1:0]          buf_disp_slot,
  input logic                      disp_buf_slot_take,
  input logic                      disp_buf_rdata_valid,
  input logic [SlotW-1:0]          disp_buf_rdata_slot,
  input logic                      copy_write,
  input logic [SlotW-1:0]          copy_slot_q,
  input logic                      buf_rsp_fill_valid,
  input logic                      rsp_buf_fill_bypass,
  input logic                      rsp_buf_rread_valid,
  input logic [SlotW-1:0]          rsp_buf_rread_slot,
  input logic [READ_BUF_SLOTS-1:0] slot_free_q,
  input logic [CountW-1:0]         used_q
);

  logic [CountW-1:0]    free_count;
  logic [NUM_HOSTS-1:0] fwd_room_q;

  always_ff @(posedge clk) begin
    fwd_room_q <= buf_trk_fwd_room;
  end

  always_comb begin
    free_count = '0;
    for (int unsigned i = 0; i < READ_BUF_SLOTS; i++) begin
      free_count = free_count + CountW'(slot_free_q[i]);
    end
  end

  // W owns the read port
  a_w_first : assert property (@(posedge clk) disable iff (!rst_n)
    !(fwd_read && disp_buf_wread_valid))
  else $error("%m: forward copy read against a W read");

  // Forward copy releases its source
  a_fwd_done : assert property (@(posedge clk) disable iff (!rst_n)
    fwd_read |=> buf_trk_fwd_done_valid && buf_trk_fwd_done_entry == $past(fwd_head_source))
  else $error("%m: forward copy read without its release");

  a_fwd_done_cause : assert property (@(posedge clk) disable iff (!rst_n)
    buf_trk_fwd_done_valid |-> $past(fwd_read))
  else $error("%m: forwarding release without a read");

  // A forward comes only after its host was offered room, takes a free slot
  // and never meets an AR take
  a_fwd_offered : assert property (@(posedge clk) disable iff (!rst_n)
    trk_fwd_valid |-> 32'(trk_fwd.host) < NUM_HOSTS &&
                      fwd_room_q[32'(trk_fwd.host) % NUM_HOSTS])
  else $error("%m: forward to host %0d without room", trk_fwd.host);

  a_fwd_take_free : assert property (@(posedge clk) disable iff (!rst_n)
    trk_fwd_valid |-> slot_free_q[buf_disp_slot] && !disp_buf_slot_take)
  else $error("%m: forward took slot %0d that was not free", buf_disp_slot);

  // A copy is written only into a reserved slot, never beside R data
  a_copy_reserved : assert property (@(posedge clk) disable iff (!rst_n)
    copy_write |-> !slot_free_q[copy_slot_q] && !disp_buf_rdata_valid)
  else $error("%m: forward copy into slot %0d", copy_slot_q);

  // Slot reservation order
  a_take_free : assert property (@(posedge clk) disable iff (!rst_n)
    disp_buf_slot_take |-> buf_disp_slot_valid && slot_free_q[buf_disp_slot])
  else $error("%m: slot %0d reserved twice", buf_disp_slot);

  a_fill_reserved : assert property (@(posedge clk) disable iff (!rst_n)
    disp_buf_rdata_valid |-> !slot_free_q[disp_buf_rdata_slot])
  else $error("%m: R data into free slot %0d", disp_buf_rdata_slot);

  a_read_reserved : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_buf_rread_valid |-> !slot_free_q[rsp_buf_rread_slot])
  else $error("%m: DRS read of free slot %0d", rsp_buf_rread_slot);

  a_read_not_filling : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_buf_rread_valid && disp_buf_rdata_valid |-> rsp_buf_rread_slot != disp_buf_rdata_slot)
  else $error("%m: slot %0d read while it fills", rsp_buf_rread_slot);

  // Keep reads off the word written, because the RAMs have no read hold
  a_read_not_copying : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_buf_rread_valid && copy_write |-> rsp_buf_rread_slot != copy_slot_q)
  else $error("%m: slot %0d read while the copy fills it", rsp_buf_rread_slot);

  a_wbuf_read_not_filling : assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_rd_en && pipe_wbuf_valid |-> wbuf_rd_entry != wbuf_wr_entry)
  else $error("%m: write-buffer entry %0d read while it fills", wbuf_rd_entry);

  a_bypass_fill : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_buf_fill_bypass |-> buf_rsp_fill_valid)
  else $error("%m: bypass without a fill");

  // Occupancy matches the free map
  a_used_count : assert property (@(posedge clk) disable iff (!rst_n)
    used_q == CountW'(READ_BUF_SLOTS) - free_count)
  else $error("%m: %0d slots counted in use, map has %0d free", used_q, free_count);

endmodule
