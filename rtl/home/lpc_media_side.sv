// Media dispatch side table

module lpc_media_side
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES  = 64,
  parameter  int unsigned EXTENT_SHIFT  = 28,
  parameter  int unsigned MEDIA_EXTENTS = 256,
  localparam int unsigned AXI_ADDR_W    = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS),
  localparam int unsigned MediaLineW    = AXI_ADDR_W - LineOffsetW,
  localparam int unsigned EntryW        = $clog2(HOME_ENTRIES)
) (
  input logic clk,

  // Media ops from the pipeline
  input logic     pipe_disp_valid,
  input disp_op_t pipe_disp,

  // AR read port
  input  logic                  rd_bypass,
  input  logic [    EntryW-1:0] rq_pick_entry,
  output logic [MediaLineW-1:0] side_ar_line,
  output logic [     HostW-1:0] disp_buf_slot_host,
  output logic [      TagW-1:0] disp_buf_slot_tag,

  // AW read port
  input  logic [    EntryW-1:0] wq_pick_entry,
  output logic [MediaLineW-1:0] side_aw_line,
  output logic                  side_aw_poison,

  // Read record port
  input  logic [    EntryW-1:0] read_disp_done_entry,
  output logic [     HostW-1:0] side_rd_host,
  output logic [      TagW-1:0] side_rd_tag,
  output logic [LocalLineW-1:0] side_rd_line,
  output logic                  side_rd_background,

  // Write record port
  input  logic [    EntryW-1:0] write_disp_done_entry,
  output logic [     HostW-1:0] side_wr_host,
  output logic [      TagW-1:0] side_wr_tag,
  output logic [LocalLineW-1:0] side_wr_line,
  output logic                  side_wr_background
);

  typedef struct packed {
    logic [HostW-1:0]      host;
    logic [TagW-1:0]       tag;
    logic [LocalLineW-1:0] line;
    logic                  poison;
    logic                  background;
  } side_t;

  side_t [HOME_ENTRIES-1:0] side_q;
  logic  [      EntryW-1:0] disp_entry;
  side_t                    disp_side;
  side_t                    queue_side;
  side_t                    ar_side;
  side_t                    aw_side;
  side_t                    rd_side;
  side_t                    wr_side;

  // Split the incoming op
  assign disp_entry           = pipe_disp.entry[EntryW-1:0];
  assign disp_side.host       = pipe_disp.host;
  assign disp_side.tag        = pipe_disp.tag;
  assign disp_side.line       = pipe_disp.line;
  assign disp_side.poison     = pipe_disp.poison;
  assign disp_side.background = pipe_disp.background;

  // Record ops by entry
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      if (pipe_disp_valid && (disp_entry == EntryW'(e))) begin
        side_q[e] <= disp_side;
      end
    end
  end

  // Read the table by one-hot select
  // AND-OR selects take about half the cells of indexed reads. The packed array
  // keeps synthesis from inferring a memory.
  always_comb begin
    queue_side = '0;
    aw_side    = '0;
    rd_side    = '0;
    wr_side    = '0;
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      queue_side = queue_side | (side_q[e] & {$bits(side_t){rq_pick_entry == EntryW'(e)}});
      aw_side    = aw_side | (side_q[e] & {$bits(side_t){wq_pick_entry == EntryW'(e)}});
      rd_side    = rd_side | (side_q[e] & {$bits(side_t){read_disp_done_entry == EntryW'(e)}});
      wr_side    = wr_side | (side_q[e] & {$bits(side_t){write_disp_done_entry == EntryW'(e)}});
    end
  end

  // Read for AR
  assign ar_side            = rd_bypass ? disp_side : queue_side;
  assign side_ar_line       = ar_side.line[MediaLineW-1:0];
  assign disp_buf_slot_host = ar_side.host;
  assign disp_buf_slot_tag  = ar_side.tag;

  // Read for AW
  assign side_aw_line       = aw_side.line[MediaLineW-1:0];
  assign side_aw_poison     = aw_side.poison;

  // Read for error records
  assign side_rd_host       = rd_side.host;
  assign side_rd_tag        = rd_side.tag;
  assign side_rd_line       = rd_side.line;
  assign side_rd_background = rd_side.background;
  assign side_wr_host       = wr_side.host;
  assign side_wr_tag        = wr_side.tag;
  assign side_wr_line       = wr_side.line;
  assign side_wr_background = wr_side.background;

  // Unused port and op fields
  logic unused_side;
  assign unused_side = ar_side.poison ^ ar_side.background ^ (^aw_side.host) ^ (^aw_side.tag) ^
                       aw_side.background ^
                       (^ar_side.line) ^ (^aw_side.line) ^ rd_side.poison ^ wr_side.poison ^
                       pipe_disp.write ^ (^pipe_disp.entry);

endmodule
