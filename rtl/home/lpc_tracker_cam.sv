// Tracker hazard compare and entry pick

module lpc_tracker_cam
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES = 68,
  parameter  int unsigned LINE_W       = 32,
  localparam int unsigned HomeEntries  = HOME_ENTRIES,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES)
) (
  input logic clk,
  input logic rst_n,

  // Entry state of the tracker
  input logic [HomeEntries-1:0] bank_trk_tail,
  input logic [HomeEntries-1:0][LINE_W-1:0] bank_trk_line,
  input logic [HomeEntries-1:0] free_req_vec,

  // Hazard compare at P0, reduced at P1
  input  logic [LINE_W-1:0] pipe_trk_line_p0,
  output logic              trk_pipe_hit_p1,
  output logic [EntryW-1:0] trk_pipe_hit_entry_p1,

  // Entry pick at P1, skipping the entry allocated at P2
  input  logic              pipe_trk_alloc_valid_p2,
  input  logic [EntryW-1:0] pipe_trk_alloc_entry_p2,
  output logic [EntryW-1:0] trk_pipe_free_entry_p1
);

  logic [HomeEntries-1:0] match_q;
  logic [     EntryW-1:0] first_entry;
  logic [     EntryW-1:0] second_entry;

  // Mark every bit at or above the lowest set bit, in log depth
  function automatic logic [HomeEntries-1:0] prefix_or(logic [HomeEntries-1:0] value);
    logic [HomeEntries-1:0] result;
    result = value;
    for (int unsigned step = 1; step < HomeEntries; step = step * 2) begin
      result = result | (result << step);
    end
    return result;
  endfunction

  // Compare tails at P0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= '0;
    end else begin
      for (int unsigned e = 0; e < HomeEntries; e++) begin
        match_q[e] <= bank_trk_tail[e] && (bank_trk_line[e] == pipe_trk_line_p0);
      end
    end
  end

  // Reduce the match at P1, at most one tail per line
  always_comb begin
    trk_pipe_hit_p1       = |match_q;
    trk_pipe_hit_entry_p1 = '0;
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      trk_pipe_hit_entry_p1 |= match_q[e] ? EntryW'(e) : '0;
    end
  end

  // Pick a free entry at P1
  // The two lowest free entries come from the state alone, and the entry
  // allocated at P2 only chooses between them, to keep P2 off the pick.
  always_comb begin
    logic [HomeEntries-1:0] first;
    logic [HomeEntries-1:0] second;
    logic [HomeEntries-1:0] rest;
    first = free_req_vec & ~(prefix_or(free_req_vec) << 1);
    rest = free_req_vec & ~first;
    second = rest & ~(prefix_or(rest) << 1);
    first_entry = '0;
    second_entry = '0;
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      first_entry |= first[e] ? EntryW'(e) : '0;
      second_entry |= second[e] ? EntryW'(e) : '0;
    end
  end

  assign trk_pipe_free_entry_p1 =
      (pipe_trk_alloc_valid_p2 && pipe_trk_alloc_entry_p2 == first_entry) ? second_entry :
                                                                             first_entry;

endmodule
