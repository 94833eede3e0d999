// Tracker hazard compare checker

module lpc_tracker_cam_chk #(
  parameter  int unsigned HOME_ENTRIES = 68,
  parameter  int unsigned LINE_W       = 32,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES),
  localparam int unsigned IndexW       = EntryW + 1
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [HOME_ENTRIES-1:0]              bank_trk_tail,
  input logic [HOME_ENTRIES-1:0][LINE_W-1:0]  bank_trk_line,
  input logic [HOME_ENTRIES-1:0]              free_req_vec,
  input logic [      LINE_W-1:0]              pipe_trk_line_p0,
  input logic                                 trk_pipe_hit_p1,
  input logic [      EntryW-1:0]              trk_pipe_hit_entry_p1,
  input logic                                 pipe_trk_alloc_valid_p2,
  input logic [      EntryW-1:0]              pipe_trk_alloc_entry_p2,
  input logic [      EntryW-1:0]              trk_pipe_free_entry_p1
);

  logic [HOME_ENTRIES-1:0] tail_matched_q;
  logic [HOME_ENTRIES-1:0] pickable;

  // Note the tails that held the P0 line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_matched_q <= '0;
    end else begin
      for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
        tail_matched_q[e] <= bank_trk_tail[e] && (bank_trk_line[e] == pipe_trk_line_p0);
      end
    end
  end

  // Hit names the tail of the line
  a_hit_is_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_pipe_hit_p1 |->
      IndexW'(trk_pipe_hit_entry_p1) < IndexW'(HOME_ENTRIES) &&
      tail_matched_q[trk_pipe_hit_entry_p1])
  else $error("%m: hit on entry %0d, which was no tail of the P0 line", trk_pipe_hit_entry_p1);

  a_tail_hits :
  assert property (@(posedge clk) disable iff (!rst_n) tail_matched_q != '0 |-> trk_pipe_hit_p1)
  else $error("%m: a tail of the P0 line was missed");

  // Pick a free entry other than the one taken at P2
  always_comb begin
    pickable = free_req_vec;
    if (pipe_trk_alloc_valid_p2 && IndexW'(pipe_trk_alloc_entry_p2) < IndexW'(HOME_ENTRIES)) begin
      pickable[pipe_trk_alloc_entry_p2] = 1'b0;
    end
  end

  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    pickable != '0 |->
      IndexW'(trk_pipe_free_entry_p1) < IndexW'(HOME_ENTRIES) && pickable[trk_pipe_free_entry_p1])
  else $error("%m: picked entry %0d is busy or taken at P2", trk_pipe_free_entry_p1);

endmodule
