// Media side table checker

module lpc_media_side_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES  = 64,
  parameter  int unsigned EXTENT_SHIFT  = 28,
  parameter  int unsigned MEDIA_EXTENTS = 256,
  localparam int unsigned AXI_ADDR_W    = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS),
  localparam int unsigned MediaLineW    = AXI_ADDR_W - LineOffsetW,
  localparam int unsigned EntryW        = $clog2(HOME_ENTRIES)
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  pipe_disp_valid,
  input disp_op_t              pipe_disp,
  input logic                  rd_bypass,
  input logic                  ar_load,
  input logic [    EntryW-1:0] rq_pick_entry,
  input logic [MediaLineW-1:0] side_ar_line,
  input logic [     HostW-1:0] disp_buf_slot_host,
  input logic [      TagW-1:0] disp_buf_slot_tag,
  input logic                  aw_load,
  input logic [    EntryW-1:0] wq_pick_entry,
  input logic [MediaLineW-1:0] side_aw_line,
  input logic                  side_aw_poison,
  input logic                  read_disp_done_valid,
  input logic [    EntryW-1:0] read_disp_done_entry,
  input logic [     HostW-1:0] side_rd_host,
  input logic [      TagW-1:0] side_rd_tag,
  input logic [LocalLineW-1:0] side_rd_line,
  input logic                  side_rd_background,
  input logic                  write_disp_done_valid,
  input logic [    EntryW-1:0] write_disp_done_entry,
  input logic [     HostW-1:0] side_wr_host,
  input logic [      TagW-1:0] side_wr_tag,
  input logic [LocalLineW-1:0] side_wr_line,
  input logic                  side_wr_background
);

  disp_op_t                op_q      [HOME_ENTRIES];
  logic [HOME_ENTRIES-1:0] written_q;
  disp_op_t                ar_op;
  logic                    ar_known;

  // Keep the last op of every entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (pipe_disp_valid && int'(pipe_disp.entry) < HOME_ENTRIES) begin
      written_q[pipe_disp.entry[EntryW-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_disp_valid && int'(pipe_disp.entry) < HOME_ENTRIES) begin
      op_q[pipe_disp.entry[EntryW-1:0]] <= pipe_disp;
    end
  end

  // Ops name table entries
  a_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_disp_valid |-> int'(pipe_disp.entry) < HOME_ENTRIES)
  else $error("%m: op for entry %0d beyond the table", pipe_disp.entry);

  // AR reads the new op on a bypass
  assign ar_op    = rd_bypass ? pipe_disp : op_q[rq_pick_entry];
  assign ar_known = rd_bypass || written_q[rq_pick_entry];

  // Check each read port only in the cycle that uses it
  // Outside those cycles the pick and done entries may hold any value, also
  // one past the end of the table, because the flops behind them load only
  // with a valid.
  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_load && ar_known |->
      side_ar_line == ar_op.line[MediaLineW-1:0] && disp_buf_slot_host == ar_op.host &&
      disp_buf_slot_tag == ar_op.tag)
  else $error("%m: AR fields differ from the op of entry %0d", rq_pick_entry);

  a_bypass_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_bypass |-> pipe_disp_valid)
  else $error("%m: AR bypass without an incoming op");

  // AW and the records read the last op of their entry
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_load && written_q[wq_pick_entry] |->
      side_aw_line == op_q[wq_pick_entry].line[MediaLineW-1:0] &&
      side_aw_poison == op_q[wq_pick_entry].poison)
  else $error("%m: AW fields differ from the op of entry %0d", wq_pick_entry);

  a_rd_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_disp_done_valid && written_q[read_disp_done_entry] |->
      side_rd_host == op_q[read_disp_done_entry].host &&
      side_rd_tag == op_q[read_disp_done_entry].tag &&
      side_rd_line == op_q[read_disp_done_entry].line &&
      side_rd_background == op_q[read_disp_done_entry].background)
  else $error("%m: read record differs from the op of entry %0d", read_disp_done_entry);

  a_wr_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_disp_done_valid && written_q[write_disp_done_entry] |->
      side_wr_host == op_q[write_disp_done_entry].host &&
      side_wr_tag == op_q[write_disp_done_entry].tag &&
      side_wr_line == op_q[write_disp_done_entry].line &&
      side_wr_background == op_q[write_disp_done_entry].background)
  else $error("%m: write record differs from the op of entry %0d", write_disp_done_entry);

endmodule
