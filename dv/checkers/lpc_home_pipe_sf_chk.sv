// Home pipeline and snoop filter checker

module lpc_home_pipe_sf_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES = 69,
  parameter  bit          FEATURE_SF   = 1'b1,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES),
  localparam int unsigned BufEntries   = HOME_ENTRIES + (FEATURE_SF ? BiReqSlots : 0)
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     pipe_trk_alloc_valid_p2,
  input logic [       EntryW-1:0] pipe_trk_alloc_entry_p2,
  input logic                     pipe_trk_evict_alloc_p4,
  input logic                     bi_trk_done_valid,
  input logic                     bi_trk_wake_valid,
  input logic                     pipe_disp_valid,
  input disp_op_t                 pipe_disp,
  input logic                     pipe_wbuf_valid,
  input logic [TrackerIndexW-1:0] pipe_wbuf_entry,
  input logic                     home_xbar_bireq_valid
);

  // Entries and buffer slots in range
  a_alloc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_alloc_valid_p2 |-> int'(pipe_trk_alloc_entry_p2) < HOME_ENTRIES)
  else $error("%m: allocation of entry %0d beyond the tracker", pipe_trk_alloc_entry_p2);

  a_disp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_disp_valid |-> int'(pipe_disp.entry) < BufEntries)
  else $error("%m: media op for entry %0d beyond the write buffer", pipe_disp.entry);

  a_wbuf_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_wbuf_valid |-> int'(pipe_wbuf_entry) < BufEntries)
  else $error("%m: write-buffer slot %0d beyond the buffer", pipe_wbuf_entry);

  // No BI traffic without the snoop filter
  if (!FEATURE_SF) begin : g_no_sf
    a_no_bireq :
    assert property (@(posedge clk) disable iff (!rst_n) !home_xbar_bireq_valid)
    else $error("%m: BIREQ sent without the snoop filter");

    a_no_bi_events :
    assert property (@(posedge clk) disable iff (!rst_n)
      !pipe_trk_evict_alloc_p4 && !bi_trk_done_valid && !bi_trk_wake_valid)
    else $error("%m: eviction or BI event without the snoop filter");
  end else begin : g_sf
    logic unused_bi;
    assign unused_bi = ^{pipe_trk_evict_alloc_p4, bi_trk_done_valid, bi_trk_wake_valid,
                         home_xbar_bireq_valid};
  end

endmodule
