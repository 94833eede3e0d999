// Tracker checker

module lpc_tracker_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES = 64,
  parameter  int unsigned REQ_ENTRIES  = 64,
  parameter  int unsigned LINE_W       = 32,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES),
  localparam int unsigned CountW       = $clog2(HOME_ENTRIES + 1)
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic [              3:0] state_q                 [HOME_ENTRIES],
  input logic [ HOME_ENTRIES-1:0] tail_q,
  input logic [ HOME_ENTRIES-1:0] has_next_q,
  input logic [       EntryW-1:0] next_q                  [HOME_ENTRIES],
  input logic [       LINE_W-1:0] line_q                  [HOME_ENTRIES],
  input logic [ HOME_ENTRIES-1:0] background_q,
  input logic [ HOME_ENTRIES-1:0] fwd_pending_q,
  input logic [ HOME_ENTRIES-1:0] free_vec,
  input logic [ HOME_ENTRIES-1:0] trk_fw_freed,
  input logic [       CountW-1:0] trk_arb_free_count,
  input logic                     pipe_trk_alloc_valid_p2,
  input logic [       EntryW-1:0] pipe_trk_alloc_entry_p2,
  input logic                     pipe_trk_denied_p2,
  input logic                     trk_pipe_start_p2,
  input logic                     pipe_trk_replay_valid_p2,
  input logic [       EntryW-1:0] pipe_trk_replay_entry_p2,
  input logic                     disp_trk_rd_done_valid,
  input logic [TrackerIndexW-1:0] disp_trk_rd_done_entry,
  input logic                     disp_trk_wr_done_valid,
  input logic [TrackerIndexW-1:0] disp_trk_wr_done_entry,
  input logic                     buf_trk_fwd_done_valid,
  input logic [TrackerIndexW-1:0] buf_trk_fwd_done_entry,
  input logic                     fwd_go_q,
  input logic [       EntryW-1:0] fwd_dst_q,
  input logic [ HOME_ENTRIES-1:0] ndr_grant,
  input logic [ HOME_ENTRIES-1:0] drs_grant,
  input logic [ HOME_ENTRIES-1:0] san_grant,
  input logic [ HOME_ENTRIES-1:0] shared_q,
  input logic [ HOME_ENTRIES-1:0] evict_q,
  input logic [ HOME_ENTRIES-1:0] sf_done_q,
  input logic [ HOME_ENTRIES-1:0] dirty_wr_q,
  input logic                     pipe_trk_evict_p2,
  input logic                     pipe_trk_shared_p2,
  input logic                     pipe_trk_sf_valid_p4,
  input logic [       EntryW-1:0] pipe_trk_sf_entry_p4,
  input logic                     pipe_trk_sf_go_p4,
  input logic                     pipe_trk_evict_alloc_p4,
  input logic [       EntryW-1:0] pipe_trk_evict_entry_p4
);

  localparam logic [3:0] StateIssued = 4'd4;

  logic [      CountW-1:0] busy_count_q;
  logic [      CountW-1:0] free_pop;
  logic [      CountW-1:0] freed_pop;
  logic [             1:0] responses_q  [HOME_ENTRIES];
  logic [             1:0] media_ops_q  [HOME_ENTRIES];
  logic [HOME_ENTRIES-1:0] responded;
  logic [HOME_ENTRIES-1:0] issued;
  logic [HOME_ENTRIES-1:0] allocated;
  logic [HOME_ENTRIES-1:0] had_dirty_q;
  logic [HOME_ENTRIES-1:0] over_answered;
  logic [HOME_ENTRIES-1:0] freed_unanswered;
  logic [HOME_ENTRIES-1:0] over_issued;
  logic [      CountW-1:0] free_req_pop;
  logic                    chain_ok;
  logic                    tails_ok;
  logic [HOME_ENTRIES-1:0] pointed;
  bit                      tail_lines   [logic [LINE_W-1:0]];

  // Lowest entry of a flag vector, for the messages
  function automatic int lowest_entry(logic [HOME_ENTRIES-1:0] flags);
    for (int e = 0; e < HOME_ENTRIES; e++) begin
      if (flags[e]) begin
        return e;
      end
    end
    return -1;
  endfunction

  // Count busy entries from allocations and frees. A free is reported in the
  // first cycle that its entry is free, so the count still holds the entries
  // reported in this cycle.
  always_comb begin
    free_pop     = '0;
    free_req_pop = '0;
    freed_pop    = '0;
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      free_pop += CountW'(free_vec[e]);
      freed_pop += CountW'(trk_fw_freed[e]);
      if (e < REQ_ENTRIES) begin
        free_req_pop += CountW'(free_vec[e]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count_q <= '0;
    end else begin
      busy_count_q <= busy_count_q + CountW'(pipe_trk_alloc_valid_p2 && !pipe_trk_evict_p2) +
                      CountW'(pipe_trk_evict_alloc_p4) - freed_pop;
    end
  end

  a_no_leak :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_count_q + free_pop == CountW'(HOME_ENTRIES) + freed_pop)
  else $error("%m: %0d busy, %0d free and %0d freed entries", busy_count_q, free_pop, freed_pop);

  a_freed_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_fw_freed & ~free_vec) == '0)
  else $error("%m: entry %0d reported freed while busy", lowest_entry(trk_fw_freed & ~free_vec));

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) trk_arb_free_count == $past(free_req_pop, 2))
  else $error("%m: free count %0d lags wrongly", trk_arb_free_count);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_alloc_valid_p2 && !pipe_trk_evict_p2 |-> free_vec[pipe_trk_alloc_entry_p2])
  else $error("%m: entry %0d allocated while busy", pipe_trk_alloc_entry_p2);

  // Completions name issued entries
  a_rd_done_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_trk_rd_done_valid |->
      disp_trk_rd_done_entry < TrackerIndexW'(HOME_ENTRIES) &&
      state_q[disp_trk_rd_done_entry[EntryW-1:0]] == StateIssued)
  else $error("%m: R data for entry %0d that has no read issued", disp_trk_rd_done_entry);

  a_wr_done_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_trk_wr_done_valid && disp_trk_wr_done_entry < TrackerIndexW'(HOME_ENTRIES) |->
      state_q[disp_trk_wr_done_entry[EntryW-1:0]] == StateIssued)
  else $error("%m: B response for entry %0d that has no write issued", disp_trk_wr_done_entry);

  a_fwd_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_trk_fwd_done_valid |-> fwd_pending_q[buf_trk_fwd_done_entry[EntryW-1:0]])
  else $error("%m: forward done for slot %0d with no forward pending", buf_trk_fwd_done_entry);

  // A forwarding source stays allocated until its slot has been copied
  a_fwd_source_held :
  assert property (@(posedge clk) disable iff (!rst_n) (fwd_pending_q & free_vec) == '0)
  else $error("%m: forwarding source freed with its copy pending");

  // Count responses and media ops of each allocation
  always_comb begin
    responded = ndr_grant | drs_grant | san_grant;
    issued    = '0;
    allocated = '0;
    if (fwd_go_q) begin
      responded[fwd_dst_q] = 1'b1;
    end
    if (disp_trk_rd_done_valid && !background_q[disp_trk_rd_done_entry[EntryW-1:0]]) begin
      responded[disp_trk_rd_done_entry[EntryW-1:0]] = 1'b1;
    end
    // A shared op issues after its snoop-filter turn, at P3 or on a replay
    if (pipe_trk_alloc_valid_p2 && trk_pipe_start_p2 && !pipe_trk_evict_p2 &&
        !pipe_trk_shared_p2) begin
      issued[pipe_trk_alloc_entry_p2] = 1'b1;
    end
    if (pipe_trk_replay_valid_p2 && (sf_done_q[pipe_trk_replay_entry_p2] ||
                                     !shared_q[pipe_trk_replay_entry_p2])) begin
      issued[pipe_trk_replay_entry_p2] = 1'b1;
    end
    if (pipe_trk_sf_valid_p4 && pipe_trk_sf_go_p4) begin
      issued[pipe_trk_sf_entry_p4] = 1'b1;
    end
    if (pipe_trk_alloc_valid_p2 && !pipe_trk_evict_p2) begin
      allocated[pipe_trk_alloc_entry_p2] = 1'b1;
    end
    if (pipe_trk_evict_alloc_p4) begin
      allocated[pipe_trk_evict_entry_p4] = 1'b1;
    end
  end

  // Update every entry in one process, so a large home stays cheap to compile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
        responses_q[e] <= '0;
        media_ops_q[e] <= '0;
      end
      had_dirty_q <= '0;
    end else begin
      for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
        if (allocated[e]) begin
          responses_q[e] <= '0;
          media_ops_q[e] <= 2'(issued[e]);
          had_dirty_q[e] <= 1'b0;
        end else begin
          if (dirty_wr_q[e]) begin
            had_dirty_q[e] <= 1'b1;
          end
          if (responded[e] && responses_q[e] != 2'd3) begin
            responses_q[e] <= responses_q[e] + 1'b1;
          end
          if (issued[e] && media_ops_q[e] != 2'd3) begin
            media_ops_q[e] <= media_ops_q[e] + 1'b1;
          end
        end
      end
    end
  end

  // Flag the entries that break a rule of their allocation
  always_comb begin
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      over_answered[e] = (responses_q[e] > 2'd1);
      freed_unanswered[e] = trk_fw_freed[e] && !evict_q[e] && (responses_q[e] != 2'd1);
      // A read that got dirty BI data writes it first and then reads the line
      over_issued[e] = (media_ops_q[e] > 2'd1 + 2'(had_dirty_q[e] && !evict_q[e]));
    end
  end

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) over_answered == '0)
  else $error("%m: entry %0d answered more than once", lowest_entry(over_answered));

  a_response_at_free :
  assert property (@(posedge clk) disable iff (!rst_n) freed_unanswered == '0)
  else $error("%m: entry %0d freed without exactly one response",
              lowest_entry(freed_unanswered));

  a_one_media_op :
  assert property (@(posedge clk) disable iff (!rst_n) over_issued == '0)
  else $error("%m: entry %0d issued to media too often", lowest_entry(over_issued));

  a_denied_no_media :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_alloc_valid_p2 && pipe_trk_denied_p2 |-> !trk_pipe_start_p2)
  else $error("%m: denied op sent to media");

  // Chains: successors are live and distinct, at most one tail per line. Each
  // successor and each tail line is marked once, so the check is linear in the
  // entries.
  always_comb begin
    chain_ok = 1'b1;
    tails_ok = 1'b1;
    pointed  = '0;
    tail_lines.delete();
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      if (tail_q[e] && free_vec[e]) begin
        chain_ok = 1'b0;
      end
      if (has_next_q[e]) begin
        if (free_vec[next_q[e]] || next_q[e] == EntryW'(e) || free_vec[e] ||
            pointed[next_q[e]]) begin
          chain_ok = 1'b0;
        end
        pointed[next_q[e]] = 1'b1;
      end
      if (tail_q[e]) begin
        if (tail_lines.exists(line_q[e])) begin
          tails_ok = 1'b0;
        end
        tail_lines[line_q[e]] = 1'b1;
      end
    end
  end

  a_chain_integrity :
  assert property (@(posedge clk) disable iff (!rst_n) chain_ok)
  else $error("%m: broken chain");

  a_one_tail_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) tails_ok)
  else $error("%m: two tails on one line");

endmodule
