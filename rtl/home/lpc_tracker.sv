// Home transaction tracker

module lpc_tracker
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  parameter  int unsigned LINE_W          = 32,
  parameter  bit          FEATURE_SF      = 1'b0,
  localparam int unsigned ReqEntries      = home_entries(TRACKER_ENTRIES, NUM_MEDIA),
  localparam int unsigned HomeEntries     = ReqEntries + (FEATURE_SF ? EvictEntries : 0),
  localparam int unsigned EntryW          = $clog2(HomeEntries),
  localparam int unsigned CountW          = $clog2(HomeEntries + 1),
  localparam int unsigned SlotW           = $clog2(BiSlots)
) (
  input logic clk,
  input logic rst_n,

  // Hazard compare at P0, reduced at P1
  input  logic [LINE_W-1:0] pipe_trk_line_p0,
  output logic              trk_pipe_hit_p1,
  output logic [EntryW-1:0] trk_pipe_hit_entry_p1,

  // Entry pick at P1 and free count for P0
  output logic [EntryW-1:0] trk_pipe_free_entry_p1,
  output logic [CountW-1:0] trk_arb_free_count,

  // Allocation and link at P2
  input  logic                  pipe_trk_alloc_valid_p2,
  input  logic     [EntryW-1:0] pipe_trk_alloc_entry_p2,
  input  home_op_t              pipe_trk_op_p2,
  input  logic                  pipe_trk_background_p2,
  input  logic                  pipe_trk_denied_p2,
  input  logic                  pipe_trk_pred_valid_p2,
  input  logic     [EntryW-1:0] pipe_trk_pred_entry_p2,
  input  logic                  pipe_trk_shared_p2,
  input  logic                  pipe_trk_evict_p2,
  output logic                  trk_pipe_start_p2,

  // Replay issue at P2, with the flags read at P1
  input  logic                     pipe_trk_replay_valid_p1,
  input  logic [       EntryW-1:0] pipe_trk_replay_entry_p1,
  input  logic                     pipe_trk_replay_valid_p2,
  input  logic [       EntryW-1:0] pipe_trk_replay_entry_p2,
  output logic                     trk_pipe_replay_sf_done_p2,
  output logic                     trk_pipe_replay_write_p2,
  output logic                     trk_pipe_replay_poison_p2,
  output logic                     trk_pipe_replay_evict_p2,
  output logic                     trk_pipe_replay_fresh_p2,
  output logic [TrackerIndexW-1:0] trk_pipe_replay_wbuf_p2,

  // Snoop-filter outcome of the op that had its turn at P3, one cycle later
  input logic              pipe_trk_sf_valid_p4,
  input logic [EntryW-1:0] pipe_trk_sf_entry_p4,
  input logic              pipe_trk_sf_go_p4,
  input logic              pipe_trk_sf_bi_p4,
  input logic              pipe_trk_sf_park_p4,
  input logic              pipe_trk_sf_stale_p4,
  input logic              pipe_trk_sf_handover_p4,
  input logic [EntryW-1:0] pipe_trk_hand_entry_p4,
  input logic              pipe_trk_evict_alloc_p4,
  input logic [EntryW-1:0] pipe_trk_evict_entry_p4,
  input logic [LINE_W-1:0] pipe_trk_evict_line_p4,

  // BI engine
  input  logic              bi_trk_done_valid,
  input  logic [EntryW-1:0] bi_trk_done_entry,
  input  logic              bi_trk_done_dirty,
  input  logic              bi_trk_done_poison,
  input  logic              bi_trk_done_evict,
  input  logic [EntryW-1:0] bi_trk_done_hand_entry,
  input  logic [ SlotW-1:0] bi_trk_done_slot,
  input  logic              bi_trk_wake_valid,
  input  logic [EntryW-1:0] bi_trk_wake_entry,
  output logic              trk_bi_evict_free_valid,
  output logic [ SlotW-1:0] trk_bi_evict_free_slot,
  output logic              trk_bi_data_free_valid,
  output logic [ SlotW-1:0] trk_bi_data_free_slot,

  // Replay source
  output logic     trk_arb_replay_valid,
  output home_op_t trk_arb_replay,
  output logic     trk_arb_replay_background,
  input  logic     arb_trk_replay_pop,

  // Media side completions
  input logic                     disp_trk_rd_done_valid,
  input logic [TrackerIndexW-1:0] disp_trk_rd_done_entry,
  input logic                     disp_trk_wr_done_valid,
  input logic [TrackerIndexW-1:0] disp_trk_wr_done_entry,
  input logic                     disp_trk_wr_done_error,
  input logic                     buf_trk_fwd_done_valid,
  input logic [TrackerIndexW-1:0] buf_trk_fwd_done_entry,

  // Forwarding, only to a host with read-buffer room
  input  logic    [NUM_HOSTS-1:0] buf_trk_fwd_room,
  output logic                    trk_fwd_valid,
  output fwd_op_t                 trk_fwd,

  // Local responses
  output logic                     pipe_rsp_ndr_valid,
  output ndr_msg_t                 pipe_rsp_ndr,
  input  logic     [NUM_HOSTS-1:0] rsp_pipe_ndr_ready,
  output logic                     pipe_rsp_drs_valid,
  output drs_msg_t                 pipe_rsp_drs,
  input  logic     [NUM_HOSTS-1:0] rsp_pipe_drs_ready,
  output logic                     home_san_done_valid,
  output bg_done_t                 home_san_done,
  output logic     [    LoadW-1:0] pipe_rsp_load,

  // Release snapshot
  output logic [HomeEntries-1:0]             trk_fw_busy,
  output logic [HomeEntries-1:0]             trk_fw_freed,
  output logic [HomeEntries-1:0][LINE_W-1:0] trk_fw_line
);

  localparam int unsigned TrackerBanks = 4;
  localparam int unsigned BankEntries = (HomeEntries + TrackerBanks - 1) / TrackerBanks;
  localparam int unsigned NumBanks = (HomeEntries + BankEntries - 1) / BankEntries;

  // Control state, held in the banks
  trk_state_e [  HomeEntries-1:0]             state_q;
  logic       [  HomeEntries-1:0]             tail_q;
  logic       [  HomeEntries-1:0]             has_next_q;
  logic       [  HomeEntries-1:0][EntryW-1:0] next_q;
  logic       [  HomeEntries-1:0]             fwd_pending_q;
  logic       [  HomeEntries-1:0]             fwd_succ_q;
  logic       [  HomeEntries-1:0]             next_forwarded_q;
  logic       [  HomeEntries-1:0]             ndr_pending_q;
  logic       [  HomeEntries-1:0]             drs_pending_q;
  logic       [  HomeEntries-1:0]             san_pending_q;
  logic       [  HomeEntries-1:0]             error_q;
  logic       [  HomeEntries-1:0]             sf_done_q;
  logic       [  HomeEntries-1:0]             evict_q;
  logic       [  HomeEntries-1:0]             fresh_q;
  logic       [  HomeEntries-1:0]             dirty_wr_q;
  logic       [  HomeEntries-1:0]             poison_q;

  // Control state of the next cycle
  logic       [  HomeEntries-1:0]             ndr_pending_next;
  logic       [  HomeEntries-1:0]             drs_pending_next;
  logic       [  HomeEntries-1:0]             sf_done_next;
  logic       [  HomeEntries-1:0]             dirty_wr_next;
  logic       [  HomeEntries-1:0]             poison_next;
  logic       [  HomeEntries-1:0]             evict_next;
  logic       [  HomeEntries-1:0]             fresh_next;

  // Replay flags of the op in P2
  logic                                       replay_sf_done_q;
  logic                                       replay_write_q;
  logic                                       replay_poison_q;
  logic                                       replay_evict_q;
  logic                                       replay_fresh_q;
  logic       [TrackerIndexW-1:0]             replay_wbuf_q;
  logic       [TrackerIndexW-1:0]             replay_wbuf_d;

  // Snoop-filter release events
  logic                                       sf_rel_valid;
  logic                                       sf_rel_next_valid;
  logic                                       bi_rel_valid;
  logic                                       bi_rel_next_valid;
  logic                                       bi_take_dirty;
  logic                                       evict_free_valid_d;
  logic       [       EntryW-1:0]             evict_free_entry_d;
  logic                                       evict_free_valid_q;
  logic       [       EntryW-1:0]             evict_free_entry_q;

  // Payload, written at allocation and held in the banks
  logic       [  HomeEntries-1:0][ HostW-1:0] host_q;
  logic       [  HomeEntries-1:0][  TagW-1:0] tag_q;
  opcode_e    [  HomeEntries-1:0]             opcode_q;
  meta_e      [  HomeEntries-1:0]             meta_q;
  logic       [  HomeEntries-1:0][LINE_W-1:0] line_q;
  bg_kind_e   [  HomeEntries-1:0]             bg_kind_q;
  logic       [  HomeEntries-1:0]             background_q;
  logic       [  HomeEntries-1:0]             fwd_source_q;
  logic       [  HomeEntries-1:0]             shared_q;

  logic       [  HomeEntries-1:0]             free_vec;
  logic       [  HomeEntries-1:0]             free_req_vec;
  logic       [  HomeEntries-1:0]             ready_vec;
  logic       [  HomeEntries-1:0]             denied_vec;

  // Completion events
  logic                                       rd_valid;
  logic       [       EntryW-1:0]             rd_entry;
  logic                                       wr_seen;
  logic       [TrackerIndexW-1:0]             wr_index;
  logic                                       wr_valid;
  logic                                       data_valid;
  logic       [        SlotW-1:0]             data_slot;
  logic       [   BiReqSlots-1:0][EntryW-1:0] data_owner_q;
  logic                                       data_free_valid_q;
  logic       [        SlotW-1:0]             data_free_slot_q;
  logic       [       EntryW-1:0]             wr_entry;
  logic                                       wr_error;
  logic                                       fwd_done_valid;
  logic       [       EntryW-1:0]             fwd_done_entry;
  logic                                       derived_valid_q;
  logic       [       EntryW-1:0]             derived_entry_q;
  logic                                       derived_valid_d;
  logic       [       EntryW-1:0]             derived_entry_d;

  logic                                       rd_next_valid;
  logic                                       rd_fail_valid;
  logic                                       rd_fail_next_valid;
  logic                                       wr_next_valid;
  logic                                       wr_next_forwarded;
  logic                                       wr_next_wake_valid;
  logic                                       derived_next_valid;

  // Entries named by each event, in the order of priority of the banks
  logic       [  HomeEntries-1:0]             alloc_sel;
  logic       [  HomeEntries-1:0]             link_sel;
  logic       [  HomeEntries-1:0]             replay_sel;
  logic       [  HomeEntries-1:0]             replay_next_sel;
  logic       [  HomeEntries-1:0]             load_sel;
  logic       [  HomeEntries-1:0]             sf_sel;
  logic       [  HomeEntries-1:0]             evict_sel;
  logic       [  HomeEntries-1:0]             hand_sel;
  logic       [  HomeEntries-1:0]             bi_sel;
  logic       [  HomeEntries-1:0]             wake_sel;
  logic       [  HomeEntries-1:0]             sf_rel_sel;
  logic       [  HomeEntries-1:0]             data_sel;
  logic       [  HomeEntries-1:0]             rd_sel;
  logic       [  HomeEntries-1:0]             wr_sel;
  logic       [  HomeEntries-1:0]             derived_sel;
  logic       [  HomeEntries-1:0]             fwd_done_sel;

  // P2 decision
  logic                                       pred_release_now;
  logic                                       pred_live;
  logic                                       new_host_read;
  logic                                       alloc_ok;
  logic                                       link;
  logic                                       fwd_now;
  logic                                       fwd_later;
  logic                                       replay_fwd;
  logic       [     MaxHosts-1:0]             fwd_room_all;
  logic                                       new_fwd_room;
  logic                                       replay_fwd_room;

  // Forward register
  logic                                       fwd_go_q;
  logic       [       EntryW-1:0]             fwd_src_q;
  logic       [       EntryW-1:0]             fwd_dst_q;

  // Response pick, replay head and free count
  logic       [  HomeEntries-1:0]             ndr_grant;
  logic       [  HomeEntries-1:0]             drs_grant;
  logic       [  HomeEntries-1:0]             san_grant;
  logic       [       EntryW-1:0]             replay_index;
  logic                                       replay_load;
  logic       [        LoadW-1:0]             load_q;

  // Decode the state vectors
  always_comb begin
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      free_vec[e]     = (state_q[e] == TRK_FREE);
      free_req_vec[e] = (state_q[e] == TRK_FREE) && (e < ReqEntries);
      ready_vec[e]    = (state_q[e] == TRK_READY);
      denied_vec[e]   = (state_q[e] == TRK_DENIED);
    end
  end

  assign trk_fw_busy = ~free_vec;

  always_comb begin
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      trk_fw_line[e] = line_q[e];
    end
  end

  // Compare tails at P0 and pick a free entry at P1
  lpc_tracker_cam #(
    .HOME_ENTRIES(HomeEntries),
    .LINE_W      (LINE_W)
  ) u_cam (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .tail_q                 (tail_q),
    .line_q                 (line_q),
    .free_req_vec           (free_req_vec),
    .pipe_trk_line_p0       (pipe_trk_line_p0),
    .trk_pipe_hit_p1        (trk_pipe_hit_p1),
    .trk_pipe_hit_entry_p1  (trk_pipe_hit_entry_p1),
    .pipe_trk_alloc_valid_p2(pipe_trk_alloc_valid_p2),
    .pipe_trk_alloc_entry_p2(pipe_trk_alloc_entry_p2),
    .trk_pipe_free_entry_p1 (trk_pipe_free_entry_p1)
  );

  // Register completion events, so the entry update starts from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid       <= 1'b0;
      wr_seen        <= 1'b0;
      fwd_done_valid <= 1'b0;
    end else begin
      rd_valid       <= disp_trk_rd_done_valid;
      wr_seen        <= disp_trk_wr_done_valid;
      fwd_done_valid <= buf_trk_fwd_done_valid;
    end
  end

  // Hold the entry of each completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_entry <= '0;
    end else if (disp_trk_rd_done_valid) begin
      rd_entry <= disp_trk_rd_done_entry[EntryW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_entry <= '0;
      wr_index <= '0;
      wr_error <= 1'b0;
    end else if (disp_trk_wr_done_valid) begin
      wr_entry <= disp_trk_wr_done_entry[EntryW-1:0];
      wr_index <= disp_trk_wr_done_entry;
      wr_error <= disp_trk_wr_done_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_done_entry <= '0;
    end else if (buf_trk_fwd_done_valid) begin
      fwd_done_entry <= buf_trk_fwd_done_entry[EntryW-1:0];
    end
  end

  // A write above the tracker entries carries the dirty data under a partial
  // write, from the write-buffer slot of its BI slot
  assign data_valid = FEATURE_SF && wr_seen && (wr_index >= TrackerIndexW'(HomeEntries));
  assign data_slot = SlotW'(wr_index - TrackerIndexW'(HomeEntries));
  assign wr_valid = wr_seen && !data_valid;

  assign rd_next_valid = rd_valid && has_next_q[rd_entry];
  // A read whose dirty data got a B error ends there, with a poisoned DRS
  assign rd_fail_valid = FEATURE_SF && wr_valid && dirty_wr_q[wr_entry] && !evict_q[wr_entry] &&
                         wr_error;
  assign rd_fail_next_valid = rd_fail_valid && has_next_q[wr_entry];
  assign wr_next_valid = wr_valid && (!dirty_wr_q[wr_entry] || evict_q[wr_entry]) &&
                         has_next_q[wr_entry];
  // A stale writeback and an eviction that hands over at its turn release at once
  assign sf_rel_valid = FEATURE_SF && pipe_trk_sf_valid_p4 &&
                        (pipe_trk_sf_stale_p4 || pipe_trk_sf_handover_p4);
  assign sf_rel_next_valid = sf_rel_valid && has_next_q[pipe_trk_sf_entry_p4];

  // An eviction that got no dirty data releases at the end of its BI phase
  assign bi_rel_valid = bi_trk_done_valid && bi_trk_done_evict && !bi_trk_done_dirty;
  assign bi_rel_next_valid = bi_rel_valid && has_next_q[bi_trk_done_entry];
  assign wr_next_forwarded = next_forwarded_q[wr_entry];
  assign derived_next_valid = derived_valid_q && has_next_q[derived_entry_q];
  assign wr_next_wake_valid = wr_next_valid && !wr_next_forwarded;

  // Release a forwarded read one cycle after its source write
  assign derived_valid_d = wr_next_valid && wr_next_forwarded;
  assign derived_entry_d = next_q[wr_entry];

  // Decide the new op at P2, seeing releases of this cycle
  assign pred_release_now = (rd_valid && (rd_entry == pipe_trk_pred_entry_p2)) ||
                            (wr_valid && (!dirty_wr_q[wr_entry] || evict_q[wr_entry]) &&
                             (wr_entry == pipe_trk_pred_entry_p2)) ||
                            (rd_fail_valid && (wr_entry == pipe_trk_pred_entry_p2)) ||
                            (derived_valid_q && (derived_entry_q == pipe_trk_pred_entry_p2)) ||
                            (sf_rel_valid && (pipe_trk_sf_entry_p4 == pipe_trk_pred_entry_p2)) ||
                            (bi_rel_valid && (bi_trk_done_entry == pipe_trk_pred_entry_p2));
  assign pred_live = pipe_trk_pred_valid_p2 && tail_q[pipe_trk_pred_entry_p2] && !pred_release_now;
  assign new_host_read = (pipe_trk_op_p2.opcode == OP_RD) && !pipe_trk_background_p2;
  assign alloc_ok = pipe_trk_alloc_valid_p2 && !pipe_trk_denied_p2;
  assign link = alloc_ok && pred_live;
  // A read waits for the write instead while the read buffer has no room for the copy
  always_comb begin
    fwd_room_all                = '0;
    fwd_room_all[NUM_HOSTS-1:0] = buf_trk_fwd_room;
  end

  assign new_fwd_room = fwd_room_all[pipe_trk_op_p2.host];
  assign replay_fwd_room = fwd_room_all[host_q[next_q[pipe_trk_replay_entry_p2]]];
  assign fwd_now         = link && new_host_read && fwd_source_q[pipe_trk_pred_entry_p2] &&
                           (state_q[pipe_trk_pred_entry_p2] == TRK_ISSUED) && new_fwd_room;
  assign fwd_later       = link && new_host_read && fwd_source_q[pipe_trk_pred_entry_p2] &&
                           (state_q[pipe_trk_pred_entry_p2] != TRK_ISSUED);
  assign replay_fwd      = pipe_trk_replay_valid_p2 && fwd_succ_q[pipe_trk_replay_entry_p2] &&
                           replay_fwd_room;

  assign trk_pipe_start_p2 = alloc_ok && !pred_live;

  // Slot of the dirty data under each partial write, in the next cycle
  logic [HomeEntries-1:0][SlotW-1:0] data_slot_next;

  // Tell P2 how to issue a replayed entry
  // The flags are read at P1 from the next state of the entry and registered,
  // so P2 sees the same values as a read of the state there, without the
  // entry index in the path. P2 follows P1 in the next cycle, and an op held
  // in P1 reads its flags again.
  assign replay_wbuf_d =
      (dirty_wr_next[pipe_trk_replay_entry_p1] && opcode_q[pipe_trk_replay_entry_p1] == OP_WRP) ?
      TrackerIndexW'(HomeEntries) + TrackerIndexW'(data_slot_next[pipe_trk_replay_entry_p1]) :
      TrackerIndexW'(pipe_trk_replay_entry_p1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_sf_done_q <= 1'b0;
      replay_write_q   <= 1'b0;
      replay_poison_q  <= 1'b0;
      replay_evict_q   <= 1'b0;
      replay_fresh_q   <= 1'b0;
      replay_wbuf_q    <= '0;
    end else if (pipe_trk_replay_valid_p1) begin
      replay_sf_done_q <= sf_done_next[pipe_trk_replay_entry_p1];
      replay_write_q   <= dirty_wr_next[pipe_trk_replay_entry_p1];
      replay_poison_q  <= poison_next[pipe_trk_replay_entry_p1];
      replay_evict_q   <= evict_next[pipe_trk_replay_entry_p1];
      replay_fresh_q   <= fresh_next[pipe_trk_replay_entry_p1];
      replay_wbuf_q    <= replay_wbuf_d;
    end
  end

  assign trk_pipe_replay_sf_done_p2 = replay_sf_done_q;
  assign trk_pipe_replay_write_p2   = replay_write_q;
  assign trk_pipe_replay_poison_p2  = replay_poison_q;
  assign trk_pipe_replay_evict_p2   = replay_evict_q;
  assign trk_pipe_replay_fresh_p2   = replay_fresh_q;
  assign trk_pipe_replay_wbuf_p2    = replay_wbuf_q;

  // Pick responses for hosts with room and the next woken entry to replay
  lpc_tracker_rsp #(
    .NUM_HOSTS   (NUM_HOSTS),
    .HOME_ENTRIES(HomeEntries),
    .LINE_W      (LINE_W)
  ) u_rsp (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ndr_pending_next         (ndr_pending_next),
    .drs_pending_next         (drs_pending_next),
    .alloc_sel                (alloc_sel),
    .alloc_host               (pipe_trk_op_p2.host),
    .san_pending_q            (san_pending_q),
    .ready_vec                (ready_vec),
    .denied_vec               (denied_vec),
    .error_q                  (error_q),
    .background_q             (background_q),
    .host_q                   (host_q),
    .tag_q                    (tag_q),
    .opcode_q                 (opcode_q),
    .meta_q                   (meta_q),
    .line_q                   (line_q),
    .bg_kind_q                (bg_kind_q),
    .load_q                   (load_q),
    .ndr_grant                (ndr_grant),
    .drs_grant                (drs_grant),
    .san_grant                (san_grant),
    .pipe_rsp_ndr_valid       (pipe_rsp_ndr_valid),
    .pipe_rsp_ndr             (pipe_rsp_ndr),
    .rsp_pipe_ndr_ready       (rsp_pipe_ndr_ready),
    .pipe_rsp_drs_valid       (pipe_rsp_drs_valid),
    .pipe_rsp_drs             (pipe_rsp_drs),
    .rsp_pipe_drs_ready       (rsp_pipe_drs_ready),
    .home_san_done_valid      (home_san_done_valid),
    .home_san_done            (home_san_done),
    .replay_load              (replay_load),
    .replay_index             (replay_index),
    .trk_arb_replay_valid     (trk_arb_replay_valid),
    .trk_arb_replay           (trk_arb_replay),
    .trk_arb_replay_background(trk_arb_replay_background),
    .arb_trk_replay_pop       (arb_trk_replay_pop)
  );

  // Decode each event to the entry it names
  function automatic logic [HomeEntries-1:0] entry_select(logic valid, logic [EntryW-1:0] entry);
    logic [HomeEntries-1:0] select;
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      select[e] = valid && (entry == EntryW'(e));
    end
    return select;
  endfunction

  assign alloc_sel = entry_select(pipe_trk_alloc_valid_p2, pipe_trk_alloc_entry_p2);
  assign link_sel = entry_select(link, pipe_trk_pred_entry_p2);
  assign replay_sel = entry_select(pipe_trk_replay_valid_p2, pipe_trk_replay_entry_p2);
  assign replay_next_sel = entry_select(replay_fwd, next_q[pipe_trk_replay_entry_p2]);
  assign load_sel = entry_select(replay_load, replay_index);
  assign sf_sel = entry_select(FEATURE_SF && pipe_trk_sf_valid_p4, pipe_trk_sf_entry_p4);
  assign evict_sel = entry_select(FEATURE_SF && pipe_trk_evict_alloc_p4, pipe_trk_evict_entry_p4);
  assign hand_sel = entry_select(
    FEATURE_SF && pipe_trk_sf_valid_p4 && pipe_trk_sf_handover_p4, pipe_trk_hand_entry_p4
  ) | entry_select(
    FEATURE_SF && bi_trk_done_valid && bi_trk_done_evict, bi_trk_done_hand_entry
  );
  assign bi_sel = entry_select(FEATURE_SF && bi_trk_done_valid, bi_trk_done_entry);
  assign sf_rel_sel = entry_select(sf_rel_valid, pipe_trk_sf_entry_p4);
  assign data_sel = entry_select(data_valid, data_owner_q[data_slot[$clog2(BiReqSlots)-1:0]]);
  assign rd_sel = entry_select(rd_valid, rd_entry);
  assign wr_sel = entry_select(wr_valid, wr_entry);
  assign derived_sel = entry_select(derived_valid_q, derived_entry_q);
  assign fwd_done_sel = entry_select(fwd_done_valid, fwd_done_entry);

  // Wake entries held for a BI slot and the successors of released entries
  assign wake_sel = entry_select(
    FEATURE_SF && bi_trk_wake_valid, bi_trk_wake_entry
  ) | entry_select(
    sf_rel_next_valid, next_q[pipe_trk_sf_entry_p4]
  ) | entry_select(
    bi_rel_next_valid, next_q[bi_trk_done_entry]
  ) | entry_select(
    rd_next_valid, next_q[rd_entry]
  ) | entry_select(
    rd_fail_next_valid, next_q[wr_entry]
  ) | entry_select(
    wr_next_wake_valid, next_q[wr_entry]
  ) | entry_select(
    derived_next_valid, next_q[derived_entry_q]
  );

  // Free an eviction entry at a hand-over, at a clean BI end or at its B response
  assign bi_take_dirty = bi_trk_done_dirty &&
                         (opcode_q[bi_trk_done_entry] != OP_WR || bi_trk_done_evict) &&
                         !background_q[bi_trk_done_entry];

  always_comb begin
    evict_free_valid_d = 1'b0;
    evict_free_entry_d = pipe_trk_sf_entry_p4;
    if (FEATURE_SF && pipe_trk_sf_valid_p4 && !pipe_trk_sf_bi_p4 && !pipe_trk_sf_park_p4 &&
        !pipe_trk_sf_stale_p4 && pipe_trk_sf_handover_p4) begin
      evict_free_valid_d = 1'b1;
    end
    if (FEATURE_SF && bi_trk_done_valid && !bi_take_dirty && bi_trk_done_evict) begin
      evict_free_valid_d = 1'b1;
      evict_free_entry_d = bi_trk_done_entry;
    end
    if (wr_valid && evict_q[wr_entry]) begin
      evict_free_valid_d = 1'b1;
      evict_free_entry_d = wr_entry;
    end
  end

  // Hold the entry state and payload in banks
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam int unsigned First = b * BankEntries;
    localparam int unsigned Count = (HomeEntries - First < BankEntries) ? HomeEntries - First :
                                                                           BankEntries;
    localparam int unsigned Last = First + Count - 1;


    lpc_tracker_bank #(
      .HOME_ENTRIES(HomeEntries),
      .BANK_ENTRIES(Count),
      .LINE_W      (LINE_W),
      .FEATURE_SF  (FEATURE_SF)
    ) u_bank (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .alloc_sel              (alloc_sel[Last:First]),
      .link_sel               (link_sel[Last:First]),
      .replay_sel             (replay_sel[Last:First]),
      .replay_next_sel        (replay_next_sel[Last:First]),
      .load_sel               (load_sel[Last:First]),
      .sf_sel                 (sf_sel[Last:First]),
      .evict_sel              (evict_sel[Last:First]),
      .hand_sel               (hand_sel[Last:First]),
      .bi_sel                 (bi_sel[Last:First]),
      .wake_sel               (wake_sel[Last:First]),
      .sf_rel_sel             (sf_rel_sel[Last:First]),
      .data_sel               (data_sel[Last:First]),
      .rd_sel                 (rd_sel[Last:First]),
      .wr_sel                 (wr_sel[Last:First]),
      .derived_sel            (derived_sel[Last:First]),
      .fwd_done_sel           (fwd_done_sel[Last:First]),
      .pipe_trk_alloc_entry_p2(pipe_trk_alloc_entry_p2),
      .pipe_trk_op_p2         (pipe_trk_op_p2),
      .pipe_trk_background_p2 (pipe_trk_background_p2),
      .pipe_trk_denied_p2     (pipe_trk_denied_p2),
      .pipe_trk_shared_p2     (pipe_trk_shared_p2),
      .pipe_trk_evict_p2      (pipe_trk_evict_p2),
      .pred_live              (pred_live),
      .fwd_now                (fwd_now),
      .fwd_later              (fwd_later),
      .replay_fwd             (replay_fwd),
      .pipe_trk_sf_bi_p4      (pipe_trk_sf_bi_p4),
      .pipe_trk_sf_park_p4    (pipe_trk_sf_park_p4),
      .pipe_trk_sf_stale_p4   (pipe_trk_sf_stale_p4),
      .pipe_trk_sf_handover_p4(pipe_trk_sf_handover_p4),
      .pipe_trk_evict_line_p4 (pipe_trk_evict_line_p4),
      .bi_trk_done_dirty      (bi_trk_done_dirty),
      .bi_trk_done_poison     (bi_trk_done_poison),
      .bi_trk_done_evict      (bi_trk_done_evict),
      .bi_trk_done_slot       (bi_trk_done_slot),
      .wr_error               (wr_error),
      .ndr_grant              (ndr_grant[Last:First]),
      .drs_grant              (drs_grant[Last:First]),
      .san_grant              (san_grant[Last:First]),
      .state_q                (state_q[Last:First]),
      .tail_q                 (tail_q[Last:First]),
      .has_next_q             (has_next_q[Last:First]),
      .next_q                 (next_q[Last:First]),
      .fwd_pending_q          (fwd_pending_q[Last:First]),
      .fwd_succ_q             (fwd_succ_q[Last:First]),
      .next_forwarded_q       (next_forwarded_q[Last:First]),
      .ndr_pending_q          (ndr_pending_q[Last:First]),
      .drs_pending_q          (drs_pending_q[Last:First]),
      .san_pending_q          (san_pending_q[Last:First]),
      .error_q                (error_q[Last:First]),
      .sf_done_q              (sf_done_q[Last:First]),
      .evict_q                (evict_q[Last:First]),
      .fresh_q                (fresh_q[Last:First]),
      .dirty_wr_q             (dirty_wr_q[Last:First]),
      .poison_q               (poison_q[Last:First]),
      .trk_fw_freed           (trk_fw_freed[Last:First]),
      .ndr_pending_next       (ndr_pending_next[Last:First]),
      .drs_pending_next       (drs_pending_next[Last:First]),
      .sf_done_next           (sf_done_next[Last:First]),
      .dirty_wr_next          (dirty_wr_next[Last:First]),
      .poison_next            (poison_next[Last:First]),
      .evict_next             (evict_next[Last:First]),
      .fresh_next             (fresh_next[Last:First]),
      .data_slot_next         (data_slot_next[Last:First]),
      .host_q                 (host_q[Last:First]),
      .tag_q                  (tag_q[Last:First]),
      .opcode_q               (opcode_q[Last:First]),
      .meta_q                 (meta_q[Last:First]),
      .line_q                 (line_q[Last:First]),
      .bg_kind_q              (bg_kind_q[Last:First]),
      .background_q           (background_q[Last:First]),
      .fwd_source_q           (fwd_source_q[Last:First])
    );
  end

  // Register the central events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derived_valid_q    <= 1'b0;
      evict_free_valid_q <= 1'b0;
    end else begin
      derived_valid_q    <= derived_valid_d;
      evict_free_valid_q <= evict_free_valid_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derived_entry_q <= '0;
    end else if (derived_valid_d) begin
      derived_entry_q <= derived_entry_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_free_entry_q <= '0;
    end else if (evict_free_valid_d) begin
      evict_free_entry_q <= evict_free_entry_d;
    end
  end

  // Keep the shared bit for the checker alone, so synthesis drops it
  always_ff @(posedge clk) begin
    if (pipe_trk_alloc_valid_p2) begin
      shared_q[pipe_trk_alloc_entry_p2] <= pipe_trk_shared_p2 || pipe_trk_evict_p2;
    end
  end

  // Remember where the dirty data under a partial write waits
  always_ff @(posedge clk) begin
    if (FEATURE_SF && bi_trk_done_valid && bi_trk_done_dirty && !bi_trk_done_evict &&
        opcode_q[bi_trk_done_entry] == OP_WRP) begin
      data_owner_q[bi_trk_done_slot[$clog2(BiReqSlots)-1:0]] <= bi_trk_done_entry;
    end
  end

  // Free the request BI slot once the dirty data under its partial write is on media
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_free_valid_q <= 1'b0;
    end else begin
      data_free_valid_q <= data_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_free_slot_q <= '0;
    end else if (data_valid) begin
      data_free_slot_q <= data_slot;
    end
  end

  assign trk_bi_data_free_valid = data_free_valid_q;
  assign trk_bi_data_free_slot = data_free_slot_q;

  // Free the BI slot of an eviction entry when the entry is freed
  assign trk_bi_evict_free_valid = evict_free_valid_q;
  assign trk_bi_evict_free_slot  = SlotW'(BiReqSlots) + SlotW'(evict_free_entry_q - EntryW'(ReqEntries));

  // Forward from the source slot one cycle after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_go_q  <= 1'b0;
      fwd_src_q <= '0;
      fwd_dst_q <= '0;
    end else begin
      fwd_go_q <= fwd_now || replay_fwd;
      if (fwd_now) begin
        fwd_src_q <= pipe_trk_pred_entry_p2;
        fwd_dst_q <= pipe_trk_alloc_entry_p2;
      end else if (replay_fwd) begin
        fwd_src_q <= pipe_trk_replay_entry_p2;
        fwd_dst_q <= next_q[pipe_trk_replay_entry_p2];
      end
    end
  end

  assign trk_fwd_valid  = fwd_go_q;
  assign trk_fwd.source = TrackerIndexW'(fwd_src_q);
  assign trk_fwd.host   = host_q[fwd_dst_q];
  assign trk_fwd.tag    = tag_q[fwd_dst_q];

  // Count free entries for the arbiter and the load level
  lpc_tracker_count #(
    .HOME_ENTRIES(HomeEntries),
    .REQ_ENTRIES (ReqEntries)
  ) u_count (
    .clk               (clk),
    .rst_n             (rst_n),
    .free_req_vec      (free_req_vec),
    .trk_arb_free_count(trk_arb_free_count),
    .load_q            (load_q)
  );

  assign pipe_rsp_load = load_q;

  // Unused bits and checker-only state
  logic unused_tracker;
  assign unused_tracker = ^{pipe_trk_op_p2.source, pipe_trk_op_p2.entry,
                            disp_trk_rd_done_entry, disp_trk_wr_done_entry,
                            buf_trk_fwd_done_entry, pipe_trk_sf_go_p4, shared_q, fwd_pending_q,
                            ndr_pending_q, drs_pending_q, sf_done_q, fresh_q, poison_q};

endmodule
