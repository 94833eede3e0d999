// Data buffer checker

module lpc_data_buf_chk
  import lpc_pkg::*;
#(
  parameter int unsigned READ_BUF_SLOTS = 64,
  localparam int unsigned SlotW         = $clog2(READ_BUF_SLOTS),
  localparam int unsigned CountW        = $clog2(READ_BUF_SLOTS + 1)
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      disp_buf_wread_valid,
  input logic                      rsp_buf_fread_valid,
  input logic [TrackerIndexW-1:0]  rsp_buf_fread_source,
  input logic                      buf_rsp_fread_grant,
  input logic                      buf_trk_fwd_done_valid,
  input logic [TrackerIndexW-1:0]  buf_trk_fwd_done_entry,
  input logic                      buf_disp_slot_valid,
  input logic [SlotW-1:0]          buf_disp_slot,
  input logic                      disp_buf_slot_take,
  input logic                      disp_buf_rdata_valid,
  input logic [SlotW-1:0]          disp_buf_rdata_slot,
  input logic                      buf_rsp_fill_valid,
  input logic                      rsp_buf_fill_bypass,
  input logic                      rsp_buf_rread_valid,
  input logic [SlotW-1:0]          rsp_buf_rread_slot,
  input logic [READ_BUF_SLOTS-1:0] slot_free_q,
  input logic [CountW-1:0]         used_q
);

  logic [CountW-1:0] free_count;

  always_comb begin
    free_count = '0;
    for (int unsigned i = 0; i < READ_BUF_SLOTS; i++) begin
      free_count = free_count + CountW'(slot_free_q[i]);
    end
  end

  // W owns the write-buffer read port whenever it asks
  a_w_first : assert property (@(posedge clk) disable iff (!rst_n)
    buf_rsp_fread_grant == !disp_buf_wread_valid)
  else $error("%m: forwarding granted against a W read");

  // A granted forwarding read releases its source one cycle later
  a_fwd_done : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_buf_fread_valid && buf_rsp_fread_grant |=> buf_trk_fwd_done_valid &&
    buf_trk_fwd_done_entry == $past(rsp_buf_fread_source))
  else $error("%m: forwarding read without its release");

  a_fwd_done_cause : assert property (@(posedge clk) disable iff (!rst_n)
    buf_trk_fwd_done_valid |-> $past(rsp_buf_fread_valid && buf_rsp_fread_grant))
  else $error("%m: forwarding release without a read");

  // Slots are reserved free, filled and read only while reserved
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

  a_bypass_fill : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_buf_fill_bypass |-> buf_rsp_fill_valid)
  else $error("%m: bypass without a fill");

  // Occupancy count matches the free map
  a_used_count : assert property (@(posedge clk) disable iff (!rst_n)
    used_q == CountW'(READ_BUF_SLOTS) - free_count)
  else $error("%m: %0d slots counted in use, map has %0d free", used_q, free_count);

endmodule
