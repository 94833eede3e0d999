// Tracker checker

module lpc_tracker_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES = 64,
  parameter  int unsigned REQ_ENTRIES  = 64,
  parameter  int unsigned LINE_W       = 32,
  parameter  int unsigned NUM_HOSTS    = 4,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES),
  localparam int unsigned CountW       = $clog2(HOME_ENTRIES + 1),
  localparam int unsigned SlotW        = $clog2(BiSlots)
) (
  input logic                                     clk,
  input logic                                     rst_n,
  input logic     [ HOME_ENTRIES-1:0][       3:0] state_q,
  input logic     [ HOME_ENTRIES-1:0]             tail_q,
  input logic     [ HOME_ENTRIES-1:0]             has_next_q,
  input logic     [ HOME_ENTRIES-1:0][EntryW-1:0] next_q,
  input logic     [ HOME_ENTRIES-1:0][LINE_W-1:0] line_q,
  input logic     [ HOME_ENTRIES-1:0]             background_q,
  input logic     [ HOME_ENTRIES-1:0]             fwd_pending_q,
  input logic     [ HOME_ENTRIES-1:0]             free_vec,
  input logic     [ HOME_ENTRIES-1:0]             trk_fw_freed,
  input logic     [       CountW-1:0]             trk_arb_free_count,
  input logic                                     pipe_trk_alloc_valid_p2,
  input logic     [       EntryW-1:0]             pipe_trk_alloc_entry_p2,
  input logic                                     pipe_trk_denied_p2,
  input logic                                     trk_pipe_start_p2,
  input logic                                     pipe_trk_replay_valid_p2,
  input logic     [       EntryW-1:0]             pipe_trk_replay_entry_p2,
  input logic                                     disp_trk_rd_done_valid,
  input logic     [TrackerIndexW-1:0]             disp_trk_rd_done_entry,
  input logic                                     disp_trk_wr_done_valid,
  input logic     [TrackerIndexW-1:0]             disp_trk_wr_done_entry,
  input logic                                     buf_trk_fwd_done_valid,
  input logic     [TrackerIndexW-1:0]             buf_trk_fwd_done_entry,
  input logic                                     fwd_go_q,
  input logic     [       EntryW-1:0]             fwd_dst_q,
  input logic     [ HOME_ENTRIES-1:0]             ndr_grant,
  input logic     [ HOME_ENTRIES-1:0]             drs_grant,
  input logic     [ HOME_ENTRIES-1:0]             san_grant,
  input logic     [ HOME_ENTRIES-1:0]             shared_q,
  input logic     [ HOME_ENTRIES-1:0]             evict_q,
  input logic     [ HOME_ENTRIES-1:0]             sf_done_q,
  input logic     [ HOME_ENTRIES-1:0]             dirty_wr_q,
  input logic                                     pipe_trk_evict_p2,
  input logic                                     pipe_trk_shared_p2,
  input logic                                     pipe_trk_sf_valid_p4,
  input logic     [       EntryW-1:0]             pipe_trk_sf_entry_p4,
  input logic                                     pipe_trk_sf_go_p4,
  input logic                                     pipe_trk_evict_alloc_p4,
  input logic     [       EntryW-1:0]             pipe_trk_evict_entry_p4,
  input logic     [ HOME_ENTRIES-1:0]             ndr_pending_q,
  input logic     [ HOME_ENTRIES-1:0]             drs_pending_q,
  input logic     [ HOME_ENTRIES-1:0]             san_pending_q,
  input logic     [ HOME_ENTRIES-1:0]             ndr_pending_next,
  input logic     [ HOME_ENTRIES-1:0]             drs_pending_next,
  input logic     [ HOME_ENTRIES-1:0][ HostW-1:0] host_q,
  input logic     [ HOME_ENTRIES-1:0][  TagW-1:0] tag_q,
  input opcode_e  [ HOME_ENTRIES-1:0]             opcode_q,
  input logic     [ HOME_ENTRIES-1:0]             poison_q,
  input logic     [ HOME_ENTRIES-1:0]             fresh_q,
  input logic     [ HOME_ENTRIES-1:0][ SlotW-1:0] data_slot_next,
  input logic                                     pipe_rsp_ndr_valid,
  input ndr_msg_t                                 pipe_rsp_ndr,
  input logic     [    NUM_HOSTS-1:0]             rsp_pipe_ndr_ready,
  input logic                                     pipe_rsp_drs_valid,
  input drs_msg_t                                 pipe_rsp_drs,
  input logic     [    NUM_HOSTS-1:0]             rsp_pipe_drs_ready,
  input logic                                     trk_pipe_replay_sf_done_p2,
  input logic                                     trk_pipe_replay_write_p2,
  input logic                                     trk_pipe_replay_poison_p2,
  input logic                                     trk_pipe_replay_evict_p2,
  input logic                                     trk_pipe_replay_fresh_p2,
  input logic     [TrackerIndexW-1:0]             trk_pipe_replay_wbuf_p2
);

  localparam logic [3:0] StateIssued = 4'd4;
  localparam logic [3:0] StateDone = 4'd6;
  localparam logic [3:0] StateDenied = 4'd7;

  logic [      CountW-1:0]      busy_count_q;
  logic [      CountW-1:0]      free_pop;
  logic [      CountW-1:0]      freed_pop;
  logic [HOME_ENTRIES-1:0][1:0] responses_q;
  logic [HOME_ENTRIES-1:0][1:0] media_ops_q;
  logic [HOME_ENTRIES-1:0]      responded;
  logic [HOME_ENTRIES-1:0]      issued;
  logic [HOME_ENTRIES-1:0]      allocated;
  logic [HOME_ENTRIES-1:0]      had_dirty_q;
  logic [HOME_ENTRIES-1:0]      over_answered;
  logic [HOME_ENTRIES-1:0]      freed_unanswered;
  logic [HOME_ENTRIES-1:0]      over_issued;
  logic [      CountW-1:0]      free_req_pop;
  logic                         chain_ok;
  logic                         tails_ok;
  logic [HOME_ENTRIES-1:0]      pointed;
  bit                           tail_lines       [logic [LINE_W-1:0]];

  // Lowest set flag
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

  // Forward source kept
  a_fwd_source_held :
  assert property (@(posedge clk) disable iff (!rst_n) (fwd_pending_q & free_vec) == '0)
  else $error("%m: forwarding source freed with its copy pending");

  // Count responses and media ops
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
    // Shared op after its turn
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

  // Flag broken entries
  always_comb begin
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      over_answered[e] = (responses_q[e] > 2'd1);
      freed_unanswered[e] = trk_fw_freed[e] && !evict_q[e] && (responses_q[e] != 2'd1);
      // Dirty data written first
      over_issued[e] = (media_ops_q[e] > 2'd1 + 2'(had_dirty_q[e] && !evict_q[e]));
    end
  end

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) over_answered == '0)
  else $error("%m: entry %0d answered more than once", lowest_entry(over_answered));

  a_response_at_free :
  assert property (@(posedge clk) disable iff (!rst_n) freed_unanswered == '0)
  else $error("%m: entry %0d freed without exactly one response", lowest_entry(freed_unanswered));

  a_one_media_op :
  assert property (@(posedge clk) disable iff (!rst_n) over_issued == '0)
  else $error("%m: entry %0d issued to media too often", lowest_entry(over_issued));

  a_denied_no_media :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_alloc_valid_p2 && pipe_trk_denied_p2 |-> !trk_pipe_start_p2)
  else $error("%m: denied op sent to media");

  // Check chains and tails
  // Each successor and tail line is marked once, so the check is linear in the entries.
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

  // Pending flags one cycle ahead
  a_ndr_pending_next :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ndr_pending_q == $past(ndr_pending_next))
  else $error("%m: NDR pending flags differ from those of the cycle before");

  a_drs_pending_next :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 drs_pending_q == $past(drs_pending_next))
  else $error("%m: DRS pending flags differ from those of the cycle before");

  // A local response names one pending entry of its host, and one is sent
  // whenever a pending entry's host has room
  logic [HOME_ENTRIES-1:0] ndr_ready_vec;
  logic [HOME_ENTRIES-1:0] drs_ready_vec;
  logic                    ndr_grant_ok;
  logic                    drs_grant_ok;
  logic [    MaxHosts-1:0] ndr_ready_all;
  logic [    MaxHosts-1:0] drs_ready_all;

  always_comb begin
    ndr_ready_all                = '0;
    drs_ready_all                = '0;
    ndr_ready_all[NUM_HOSTS-1:0] = rsp_pipe_ndr_ready;
    drs_ready_all[NUM_HOSTS-1:0] = rsp_pipe_drs_ready;
    ndr_grant_ok                 = 1'b1;
    drs_grant_ok                 = 1'b1;
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      ndr_ready_vec[e] = ndr_pending_q[e] && ndr_ready_all[host_q[e]];
      drs_ready_vec[e] = drs_pending_q[e] && drs_ready_all[host_q[e]];
      if (ndr_grant[e] && (!ndr_ready_vec[e] || host_q[e] != pipe_rsp_ndr.host ||
                           tag_q[e] != pipe_rsp_ndr.tag)) begin
        ndr_grant_ok = 1'b0;
      end
      if (drs_grant[e] && (!drs_ready_vec[e] || host_q[e] != pipe_rsp_drs.host ||
                           tag_q[e] != pipe_rsp_drs.tag)) begin
        drs_grant_ok = 1'b0;
      end
    end
  end

  a_ndr_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_grant_ok && $onehot0(
    ndr_grant
  ) && (pipe_rsp_ndr_valid == (ndr_grant != '0)))
  else
    $error("%m: NDR for host %0d does not name one pending entry of that host", pipe_rsp_ndr.host);

  a_drs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) drs_grant_ok && $onehot0(
    drs_grant
  ) && (pipe_rsp_drs_valid == (drs_grant != '0)))
  else
    $error("%m: DRS for host %0d does not name one pending entry of that host", pipe_rsp_drs.host);

  a_ndr_sent :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_ready_vec != '0 |-> pipe_rsp_ndr_valid)
  else $error("%m: entry %0d waits for an NDR to a host with room", lowest_entry(ndr_ready_vec));

  a_drs_sent :
  assert property (@(posedge clk) disable iff (!rst_n) drs_ready_vec != '0 |-> pipe_rsp_drs_valid)
  else $error("%m: entry %0d waits for a DRS to a host with room", lowest_entry(drs_ready_vec));

  // A finished entry waits only for a response or a copy, so an entry whose
  // state does not change in a cycle without an event of its own is never left
  // finished with nothing pending
  logic [HOME_ENTRIES-1:0] idle_done;

  always_comb begin
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      idle_done[e] = (state_q[e] == StateDone || state_q[e] == StateDenied) &&
                     !ndr_pending_q[e] && !drs_pending_q[e] && !san_pending_q[e] &&
                     !fwd_pending_q[e];
    end
  end

  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) idle_done == '0)
  else $error("%m: entry %0d finished with nothing pending", lowest_entry(idle_done));

  // P2 reads the replay flags from a register loaded at P1, so they must equal
  // the state of the entry at P2
  logic [ HOME_ENTRIES-1:0][SlotW-1:0] data_slot_q;
  logic [TrackerIndexW-1:0]            replay_wbuf;
  logic                                replay_at_p2;

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      data_slot_q[e] <= data_slot_next[e];
    end
  end

  assign replay_at_p2 = pipe_trk_replay_valid_p2 || pipe_trk_evict_p2;
  assign replay_wbuf = (dirty_wr_q[pipe_trk_replay_entry_p2] &&
                        opcode_q[pipe_trk_replay_entry_p2] == OP_WRP) ?
                       TrackerIndexW'(HOME_ENTRIES) +
                       TrackerIndexW'(data_slot_q[pipe_trk_replay_entry_p2]) :
                       TrackerIndexW'(pipe_trk_replay_entry_p2);

  a_replay_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 replay_at_p2 |->
      trk_pipe_replay_sf_done_p2 == sf_done_q[pipe_trk_replay_entry_p2] &&
      trk_pipe_replay_write_p2 == dirty_wr_q[pipe_trk_replay_entry_p2] &&
      trk_pipe_replay_poison_p2 == poison_q[pipe_trk_replay_entry_p2] &&
      trk_pipe_replay_evict_p2 == evict_q[pipe_trk_replay_entry_p2] &&
      trk_pipe_replay_fresh_p2 == fresh_q[pipe_trk_replay_entry_p2] &&
      trk_pipe_replay_wbuf_p2 == replay_wbuf)
  else
    $error("%m: replay flags of entry %0d at P2 differ from its state", pipe_trk_replay_entry_p2);

endmodule
