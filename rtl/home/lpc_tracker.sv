// Home transaction tracker

module lpc_tracker
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  parameter  int unsigned LINE_W          = 32,
  parameter  bit          FEATURE_SF      = 1'b0,
  localparam int unsigned ReqEntries      = request_entries(TRACKER_ENTRIES, NUM_MEDIA, FEATURE_SF),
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

  // Replay issue at P2
  input  logic              pipe_trk_replay_valid_p2,
  input  logic [EntryW-1:0] pipe_trk_replay_entry_p2,
  output logic              trk_pipe_replay_sf_done_p2,
  output logic              trk_pipe_replay_write_p2,
  output logic              trk_pipe_replay_poison_p2,
  output logic              trk_pipe_replay_evict_p2,
  output logic              trk_pipe_replay_fresh_p2,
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
  output logic [HomeEntries-1:0] trk_fw_busy,
  output logic [HomeEntries-1:0] trk_fw_freed
);

  typedef enum logic [3:0] {
    ST_FREE   = 4'd0,
    ST_WAIT   = 4'd1,
    ST_READY  = 4'd2,
    ST_REPLAY = 4'd3,
    ST_ISSUED = 4'd4,
    ST_FWD    = 4'd5,
    ST_DONE   = 4'd6,
    ST_DENIED = 4'd7,
    ST_BI     = 4'd8,
    ST_PARK   = 4'd9
  } entry_state_e;

  // Control state
  entry_state_e                   state_q            [HomeEntries];
  logic         [HomeEntries-1:0] tail_q;
  logic         [HomeEntries-1:0] has_next_q;
  logic         [     EntryW-1:0] next_q             [HomeEntries];
  logic         [HomeEntries-1:0] fwd_pending_q;
  logic         [HomeEntries-1:0] fwd_succ_q;
  logic         [HomeEntries-1:0] next_forwarded_q;
  logic         [HomeEntries-1:0] ndr_pending_q;
  logic         [HomeEntries-1:0] drs_pending_q;
  logic         [HomeEntries-1:0] san_pending_q;
  logic         [HomeEntries-1:0] error_q;
  logic         [HomeEntries-1:0] sf_done_q;
  logic         [HomeEntries-1:0] evict_q;
  logic         [HomeEntries-1:0] fresh_q;
  logic         [HomeEntries-1:0] dirty_wr_q;
  logic         [HomeEntries-1:0] poison_q;
  logic         [      SlotW-1:0] data_slot_q        [HomeEntries];
  logic         [     EntryW-1:0] data_owner_q       [ BiReqSlots];

  entry_state_e                   state_d            [HomeEntries];
  logic         [HomeEntries-1:0] tail_d;
  logic         [HomeEntries-1:0] has_next_d;
  logic         [     EntryW-1:0] next_d             [HomeEntries];
  logic         [HomeEntries-1:0] fwd_pending_d;
  logic         [HomeEntries-1:0] fwd_succ_d;
  logic         [HomeEntries-1:0] next_forwarded_d;
  logic         [HomeEntries-1:0] ndr_pending_d;
  logic         [HomeEntries-1:0] drs_pending_d;
  logic         [HomeEntries-1:0] san_pending_d;
  logic         [HomeEntries-1:0] error_d;
  logic         [HomeEntries-1:0] sf_done_d;
  logic         [HomeEntries-1:0] evict_d;
  logic         [HomeEntries-1:0] fresh_d;
  logic         [HomeEntries-1:0] dirty_wr_d;
  logic         [HomeEntries-1:0] poison_d;

  // Snoop-filter release events
  logic                           sf_rel_valid;
  logic                           sf_rel_next_valid;
  logic                           bi_rel_valid;
  logic                           bi_rel_next_valid;
  logic                           evict_free_valid_d;
  logic         [     EntryW-1:0] evict_free_entry_d;
  logic                           evict_free_valid_q;
  logic         [     EntryW-1:0] evict_free_entry_q;

  // Payload, written at allocation
  logic         [      HostW-1:0] host_q             [HomeEntries];
  logic         [       TagW-1:0] tag_q              [HomeEntries];
  opcode_e                        opcode_q           [HomeEntries];
  meta_e                          meta_q             [HomeEntries];
  logic         [     LINE_W-1:0] line_q             [HomeEntries];
  bg_kind_e                       bg_kind_q          [HomeEntries];
  logic         [HomeEntries-1:0] background_q;
  logic         [HomeEntries-1:0] fwd_source_q;
  logic         [HomeEntries-1:0] shared_q;

  logic         [HomeEntries-1:0] free_vec;
  logic         [HomeEntries-1:0] free_req_vec;
  logic         [HomeEntries-1:0] ready_vec;
  logic         [HomeEntries-1:0] denied_vec;

  // Completion events
  logic                           rd_valid;
  logic         [     EntryW-1:0] rd_entry;
  logic                           wr_seen;
  logic         [TrackerIndexW-1:0] wr_index;
  logic                           wr_valid;
  logic                           data_valid;
  logic         [      SlotW-1:0] data_slot;
  logic                           data_free_valid_q;
  logic         [      SlotW-1:0] data_free_slot_q;
  logic         [     EntryW-1:0] wr_entry;
  logic                           wr_error;
  logic                           fwd_done_valid;
  logic         [     EntryW-1:0] fwd_done_entry;
  logic                           derived_valid_q;
  logic         [     EntryW-1:0] derived_entry_q;
  logic                           derived_valid_d;
  logic         [     EntryW-1:0] derived_entry_d;

  logic                           rd_next_valid;
  logic                           rd_fail_valid;
  logic                           rd_fail_next_valid;
  logic                           wr_next_valid;
  logic                           wr_next_forwarded;
  logic                           derived_next_valid;

  // P2 decision
  logic                           pred_release_now;
  logic                           pred_live;
  logic                           new_host_read;
  logic                           alloc_ok;
  logic                           link;
  logic                           fwd_now;
  logic                           fwd_later;
  logic                           replay_fwd;
  logic         [   MaxHosts-1:0] fwd_room_all;
  logic                           new_fwd_room;
  logic                           replay_fwd_room;

  // Forward register
  logic                           fwd_go_q;
  logic         [     EntryW-1:0] fwd_src_q;
  logic         [     EntryW-1:0] fwd_dst_q;

  // Response pick, replay head and free count
  logic         [HomeEntries-1:0] ndr_grant;
  logic         [HomeEntries-1:0] drs_grant;
  logic         [HomeEntries-1:0] san_grant;
  logic         [     EntryW-1:0] replay_index;
  logic                           replay_load;
  logic         [      LoadW-1:0] load_q;

  // Decode the state vectors
  always_comb begin
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      free_vec[e]     = (state_q[e] == ST_FREE);
      free_req_vec[e] = (state_q[e] == ST_FREE) && (e < ReqEntries);
      ready_vec[e]    = (state_q[e] == ST_READY);
      denied_vec[e]   = (state_q[e] == ST_DENIED);
    end
  end

  assign trk_fw_busy = ~free_vec;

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

  always_ff @(posedge clk) begin
    rd_entry       <= disp_trk_rd_done_entry[EntryW-1:0];
    wr_entry       <= disp_trk_wr_done_entry[EntryW-1:0];
    wr_index       <= disp_trk_wr_done_entry;
    wr_error       <= disp_trk_wr_done_error;
    fwd_done_entry <= buf_trk_fwd_done_entry[EntryW-1:0];
  end

  // A write above the tracker entries carries the dirty data under a partial
  // write, from the write-buffer slot of its BI slot
  assign data_valid = FEATURE_SF && wr_seen && (wr_index >= TrackerIndexW'(HomeEntries));
  assign data_slot  = SlotW'(wr_index - TrackerIndexW'(HomeEntries));
  assign wr_valid   = wr_seen && !data_valid;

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

  assign new_fwd_room    = fwd_room_all[pipe_trk_op_p2.host];
  assign replay_fwd_room = fwd_room_all[host_q[next_q[pipe_trk_replay_entry_p2]]];
  assign fwd_now         = link && new_host_read && fwd_source_q[pipe_trk_pred_entry_p2] &&
                           (state_q[pipe_trk_pred_entry_p2] == ST_ISSUED) && new_fwd_room;
  assign fwd_later       = link && new_host_read && fwd_source_q[pipe_trk_pred_entry_p2] &&
                           (state_q[pipe_trk_pred_entry_p2] != ST_ISSUED);
  assign replay_fwd      = pipe_trk_replay_valid_p2 && fwd_succ_q[pipe_trk_replay_entry_p2] &&
                           replay_fwd_room;

  assign trk_pipe_start_p2 = alloc_ok && !pred_live;

  // Tell P2 how to issue a replayed entry
  assign trk_pipe_replay_sf_done_p2 = sf_done_q[pipe_trk_replay_entry_p2];
  assign trk_pipe_replay_write_p2   = dirty_wr_q[pipe_trk_replay_entry_p2];
  assign trk_pipe_replay_poison_p2  = poison_q[pipe_trk_replay_entry_p2];
  assign trk_pipe_replay_evict_p2   = evict_q[pipe_trk_replay_entry_p2];
  assign trk_pipe_replay_fresh_p2   = fresh_q[pipe_trk_replay_entry_p2];
  assign trk_pipe_replay_wbuf_p2    =
      (dirty_wr_q[pipe_trk_replay_entry_p2] && opcode_q[pipe_trk_replay_entry_p2] == OP_WRP) ?
      TrackerIndexW'(HomeEntries) + TrackerIndexW'(data_slot_q[pipe_trk_replay_entry_p2]) :
      TrackerIndexW'(pipe_trk_replay_entry_p2);

  // Pick responses for hosts with room and the next woken entry to replay
  lpc_tracker_rsp #(
    .NUM_HOSTS   (NUM_HOSTS),
    .HOME_ENTRIES(HomeEntries),
    .LINE_W      (LINE_W)
  ) u_rsp (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ndr_pending_q            (ndr_pending_q),
    .drs_pending_q            (drs_pending_q),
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

  // Next entry state
  always_comb begin
    state_d          = state_q;
    tail_d           = tail_q;
    has_next_d       = has_next_q;
    next_d           = next_q;
    fwd_pending_d    = fwd_pending_q;
    fwd_succ_d       = fwd_succ_q;
    next_forwarded_d = next_forwarded_q;
    ndr_pending_d    = ndr_pending_q;
    drs_pending_d    = drs_pending_q;
    san_pending_d    = san_pending_q;
    error_d          = error_q;
    sf_done_d        = sf_done_q;
    evict_d          = evict_q;
    fresh_d          = fresh_q;
    dirty_wr_d       = dirty_wr_q;
    poison_d         = poison_q;
    evict_free_valid_d = 1'b0;
    evict_free_entry_d = pipe_trk_sf_entry_p4;

    // Allocate the new entry, or link a new eviction
    if (pipe_trk_alloc_valid_p2) begin
      sf_done_d[pipe_trk_alloc_entry_p2] = 1'b0;
      evict_d[pipe_trk_alloc_entry_p2] = pipe_trk_evict_p2;
      fresh_d[pipe_trk_alloc_entry_p2] = 1'b0;
      dirty_wr_d[pipe_trk_alloc_entry_p2] = 1'b0;
      poison_d[pipe_trk_alloc_entry_p2] = 1'b0;
      tail_d[pipe_trk_alloc_entry_p2] = alloc_ok;
      has_next_d[pipe_trk_alloc_entry_p2] = 1'b0;
      fwd_pending_d[pipe_trk_alloc_entry_p2] = 1'b0;
      fwd_succ_d[pipe_trk_alloc_entry_p2] = 1'b0;
      next_forwarded_d[pipe_trk_alloc_entry_p2] = 1'b0;
      san_pending_d[pipe_trk_alloc_entry_p2] = 1'b0;
      error_d[pipe_trk_alloc_entry_p2] = pipe_trk_denied_p2;
      ndr_pending_d[pipe_trk_alloc_entry_p2] = pipe_trk_denied_p2 &&
                                               (pipe_trk_op_p2.opcode != OP_RD);
      drs_pending_d[pipe_trk_alloc_entry_p2] = pipe_trk_denied_p2 &&
                                               (pipe_trk_op_p2.opcode == OP_RD);
      if (pipe_trk_denied_p2) begin
        state_d[pipe_trk_alloc_entry_p2] = ST_DENIED;
      end else if (!pred_live) begin
        state_d[pipe_trk_alloc_entry_p2] = ST_ISSUED;
      end else if (fwd_now) begin
        state_d[pipe_trk_alloc_entry_p2] = ST_FWD;
      end else begin
        state_d[pipe_trk_alloc_entry_p2] = ST_WAIT;
      end
    end

    // Link behind the live tail
    if (link) begin
      tail_d[pipe_trk_pred_entry_p2]     = 1'b0;
      has_next_d[pipe_trk_pred_entry_p2] = 1'b1;
      next_d[pipe_trk_pred_entry_p2]     = pipe_trk_alloc_entry_p2;
      if (fwd_now) begin
        fwd_pending_d[pipe_trk_pred_entry_p2]    = 1'b1;
        next_forwarded_d[pipe_trk_pred_entry_p2] = 1'b1;
      end
      if (fwd_later) begin
        fwd_succ_d[pipe_trk_pred_entry_p2] = 1'b1;
      end
    end

    // Issue a replayed entry and forward its waiting successor
    if (pipe_trk_replay_valid_p2) begin
      state_d[pipe_trk_replay_entry_p2]    = ST_ISSUED;
      fwd_succ_d[pipe_trk_replay_entry_p2] = 1'b0;
      if (replay_fwd) begin
        fwd_pending_d[pipe_trk_replay_entry_p2]    = 1'b1;
        next_forwarded_d[pipe_trk_replay_entry_p2] = 1'b1;
        state_d[next_q[pipe_trk_replay_entry_p2]]  = ST_FWD;
      end
    end

    // Move the picked entry to the replay head
    if (replay_load) begin
      state_d[replay_index] = ST_REPLAY;
    end

    // Apply the snoop-filter outcome of the op that had its turn
    if (FEATURE_SF && pipe_trk_sf_valid_p4) begin
      if (pipe_trk_sf_bi_p4) begin
        state_d[pipe_trk_sf_entry_p4] = ST_BI;
      end else if (pipe_trk_sf_park_p4) begin
        state_d[pipe_trk_sf_entry_p4] = ST_PARK;
      end else if (pipe_trk_sf_stale_p4) begin
        state_d[pipe_trk_sf_entry_p4]       = ST_DONE;
        ndr_pending_d[pipe_trk_sf_entry_p4] = 1'b1;
      end else if (pipe_trk_sf_handover_p4) begin
        state_d[pipe_trk_sf_entry_p4] = ST_DONE;
        evict_free_valid_d            = 1'b1;
      end else begin
        sf_done_d[pipe_trk_sf_entry_p4] = 1'b1;
      end
    end

    // Reserve an eviction entry, which links at its own P2
    if (FEATURE_SF && pipe_trk_evict_alloc_p4) begin
      state_d[pipe_trk_evict_entry_p4]  = ST_READY;
      evict_d[pipe_trk_evict_entry_p4]  = 1'b1;
      fresh_d[pipe_trk_evict_entry_p4]  = 1'b1;
      sf_done_d[pipe_trk_evict_entry_p4] = 1'b0;
      tail_d[pipe_trk_evict_entry_p4]   = 1'b0;
      has_next_d[pipe_trk_evict_entry_p4] = 1'b0;
      dirty_wr_d[pipe_trk_evict_entry_p4] = 1'b0;
      poison_d[pipe_trk_evict_entry_p4] = 1'b0;
      fwd_succ_d[pipe_trk_evict_entry_p4] = 1'b0;
      fwd_pending_d[pipe_trk_evict_entry_p4] = 1'b0;
      next_forwarded_d[pipe_trk_evict_entry_p4] = 1'b0;
      ndr_pending_d[pipe_trk_evict_entry_p4] = 1'b0;
      drs_pending_d[pipe_trk_evict_entry_p4] = 1'b0;
      san_pending_d[pipe_trk_evict_entry_p4] = 1'b0;
      error_d[pipe_trk_evict_entry_p4] = 1'b0;
    end

    // Hand the way to the parked entry at the end of an eviction
    if (FEATURE_SF && pipe_trk_sf_valid_p4 && pipe_trk_sf_handover_p4) begin
      state_d[pipe_trk_hand_entry_p4] = ST_READY;
    end

    // End a BI phase: replay the owner with its snoop-filter turn done
    if (FEATURE_SF && bi_trk_done_valid) begin
      sf_done_d[bi_trk_done_entry] = 1'b1;
      if (bi_trk_done_evict) begin
        state_d[bi_trk_done_hand_entry] = ST_READY;
      end
      if (bi_trk_done_dirty && (opcode_q[bi_trk_done_entry] != OP_WR || bi_trk_done_evict) &&
          !background_q[bi_trk_done_entry]) begin
        dirty_wr_d[bi_trk_done_entry] = 1'b1;
        poison_d[bi_trk_done_entry]   = bi_trk_done_poison;
        state_d[bi_trk_done_entry]    = ST_READY;
      end else if (bi_trk_done_evict) begin
        state_d[bi_trk_done_entry] = ST_DONE;
        tail_d[bi_trk_done_entry]  = 1'b0;
        has_next_d[bi_trk_done_entry] = 1'b0;
        evict_free_valid_d         = 1'b1;
        evict_free_entry_d         = bi_trk_done_entry;
      end else begin
        state_d[bi_trk_done_entry] = ST_READY;
      end
    end

    // Wake an entry whose BI slot or eviction entry is now held for it
    if (FEATURE_SF && bi_trk_wake_valid) begin
      state_d[bi_trk_wake_entry] = ST_READY;
    end

    // Release at a stale writeback or a clean hand-over
    if (sf_rel_valid) begin
      tail_d[pipe_trk_sf_entry_p4]     = 1'b0;
      has_next_d[pipe_trk_sf_entry_p4] = 1'b0;
    end
    if (sf_rel_next_valid) begin
      state_d[next_q[pipe_trk_sf_entry_p4]] = ST_READY;
    end
    if (bi_rel_next_valid) begin
      state_d[next_q[bi_trk_done_entry]] = ST_READY;
    end

    // Wake successors of released entries
    if (rd_next_valid) begin
      state_d[next_q[rd_entry]] = ST_READY;
    end
    if (rd_fail_next_valid) begin
      state_d[next_q[wr_entry]] = ST_READY;
    end
    if (wr_next_valid && !wr_next_forwarded) begin
      state_d[next_q[wr_entry]] = ST_READY;
    end
    if (derived_next_valid) begin
      state_d[next_q[derived_entry_q]] = ST_READY;
    end

    // Write the partial write itself once the dirty data under it is on media
    if (data_valid) begin
      dirty_wr_d[data_owner_q[data_slot[$clog2(BiReqSlots)-1:0]]] = 1'b0;
      state_d[data_owner_q[data_slot[$clog2(BiReqSlots)-1:0]]]    = ST_READY;
    end

    // Read the line again after the dirty data of a read reached media
    if (wr_valid && dirty_wr_q[wr_entry] && !evict_q[wr_entry] && !wr_error) begin
      dirty_wr_d[wr_entry] = 1'b0;
      state_d[wr_entry]    = ST_READY;
    end

    // Release a read whose dirty data media refused, and answer it with poison.
    // Reading the line again would return the data that the BIRSP replaced.
    if (rd_fail_valid) begin
      dirty_wr_d[wr_entry]    = 1'b0;
      tail_d[wr_entry]        = 1'b0;
      has_next_d[wr_entry]    = 1'b0;
      fwd_succ_d[wr_entry]    = 1'b0;
      state_d[wr_entry]       = ST_DONE;
      error_d[wr_entry]       = 1'b1;
      drs_pending_d[wr_entry] = 1'b1;
    end

    // Release a read whose data is in the read buffer
    if (rd_valid) begin
      tail_d[rd_entry]     = 1'b0;
      has_next_d[rd_entry] = 1'b0;
      fwd_succ_d[rd_entry] = 1'b0;
      if (background_q[rd_entry]) begin
        state_d[rd_entry]       = ST_DONE;
        san_pending_d[rd_entry] = 1'b1;
      end else begin
        state_d[rd_entry] = ST_FREE;
      end
    end

    // Release a write at its B response, and an eviction without a response
    if (wr_valid && (!dirty_wr_q[wr_entry] || evict_q[wr_entry])) begin
      tail_d[wr_entry]     = 1'b0;
      has_next_d[wr_entry] = 1'b0;
      fwd_succ_d[wr_entry] = 1'b0;
      state_d[wr_entry]    = ST_DONE;
      error_d[wr_entry]    = wr_error;
      if (evict_q[wr_entry]) begin
        evict_free_valid_d = 1'b1;
        evict_free_entry_d = wr_entry;
      end else if (background_q[wr_entry]) begin
        san_pending_d[wr_entry] = 1'b1;
      end else begin
        ndr_pending_d[wr_entry] = 1'b1;
      end
    end

    // Release and free a forwarded read
    if (derived_valid_q) begin
      tail_d[derived_entry_q]     = 1'b0;
      has_next_d[derived_entry_q] = 1'b0;
      state_d[derived_entry_q]    = ST_FREE;
    end

    // Clear sent responses and finished forwards
    ndr_pending_d = ndr_pending_d & ~ndr_grant;
    drs_pending_d = drs_pending_d & ~drs_grant;
    san_pending_d = san_pending_d & ~san_grant;
    if (fwd_done_valid) begin
      fwd_pending_d[fwd_done_entry] = 1'b0;
    end

    // Free finished entries, whose chain links were cleared at their release
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      if ((state_d[e] == ST_DONE || state_d[e] == ST_DENIED) && !ndr_pending_d[e] &&
          !drs_pending_d[e] && !san_pending_d[e] && !fwd_pending_d[e]) begin
        state_d[e] = ST_FREE;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      trk_fw_freed[e] = (state_q[e] != ST_FREE) && (state_d[e] == ST_FREE);
    end
  end

  // Update control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < HomeEntries; e++) begin
        state_q[e] <= ST_FREE;
        next_q[e]  <= '0;
      end
      tail_q           <= '0;
      has_next_q       <= '0;
      fwd_pending_q    <= '0;
      fwd_succ_q       <= '0;
      next_forwarded_q <= '0;
      ndr_pending_q    <= '0;
      drs_pending_q    <= '0;
      san_pending_q    <= '0;
      error_q          <= '0;
      derived_valid_q  <= 1'b0;
      derived_entry_q  <= '0;
      sf_done_q        <= '0;
      evict_q          <= '0;
      fresh_q          <= '0;
      dirty_wr_q       <= '0;
      poison_q         <= '0;
      evict_free_valid_q <= 1'b0;
      evict_free_entry_q <= '0;
    end else begin
      state_q          <= state_d;
      next_q           <= next_d;
      sf_done_q        <= sf_done_d;
      evict_q          <= evict_d;
      fresh_q          <= fresh_d;
      dirty_wr_q       <= dirty_wr_d;
      poison_q         <= poison_d;
      evict_free_valid_q <= evict_free_valid_d;
      evict_free_entry_q <= evict_free_entry_d;
      tail_q           <= tail_d;
      has_next_q       <= has_next_d;
      fwd_pending_q    <= fwd_pending_d;
      fwd_succ_q       <= fwd_succ_d;
      next_forwarded_q <= next_forwarded_d;
      ndr_pending_q    <= ndr_pending_d;
      drs_pending_q    <= drs_pending_d;
      san_pending_q    <= san_pending_d;
      error_q          <= error_d;
      derived_valid_q  <= derived_valid_d;
      derived_entry_q  <= derived_entry_d;
    end
  end

  // Write the payload at allocation
  always_ff @(posedge clk) begin
    if (pipe_trk_alloc_valid_p2) begin
      host_q[pipe_trk_alloc_entry_p2] <= pipe_trk_op_p2.host;
      tag_q[pipe_trk_alloc_entry_p2] <= pipe_trk_op_p2.tag;
      opcode_q[pipe_trk_alloc_entry_p2] <= pipe_trk_op_p2.opcode;
      meta_q[pipe_trk_alloc_entry_p2] <= pipe_trk_op_p2.meta;
      line_q[pipe_trk_alloc_entry_p2] <= pipe_trk_op_p2.line[LINE_W-1:0];
      bg_kind_q[pipe_trk_alloc_entry_p2] <= pipe_trk_op_p2.bg_kind;
      background_q[pipe_trk_alloc_entry_p2] <= pipe_trk_background_p2;
      shared_q[pipe_trk_alloc_entry_p2] <= pipe_trk_shared_p2 || pipe_trk_evict_p2;
      fwd_source_q[pipe_trk_alloc_entry_p2] <= (pipe_trk_op_p2.opcode == OP_WR) &&
                                               (pipe_trk_op_p2.meta != META_WB) &&
                                               !pipe_trk_background_p2 && !pipe_trk_shared_p2;
    end
    if (FEATURE_SF && pipe_trk_evict_alloc_p4) begin
      line_q[pipe_trk_evict_entry_p4] <= pipe_trk_evict_line_p4;
      opcode_q[pipe_trk_evict_entry_p4] <= OP_WR;
      meta_q[pipe_trk_evict_entry_p4] <= META_WB;
      host_q[pipe_trk_evict_entry_p4] <= '0;
      tag_q[pipe_trk_evict_entry_p4] <= '0;
      bg_kind_q[pipe_trk_evict_entry_p4] <= BG_ZERO_WRITE;
      background_q[pipe_trk_evict_entry_p4] <= 1'b0;
      fwd_source_q[pipe_trk_evict_entry_p4] <= 1'b0;
    end
  end

  // Remember where the dirty data under a partial write waits
  always_ff @(posedge clk) begin
    if (FEATURE_SF && bi_trk_done_valid && bi_trk_done_dirty && !bi_trk_done_evict &&
        opcode_q[bi_trk_done_entry] == OP_WRP) begin
      data_slot_q[bi_trk_done_entry] <= bi_trk_done_slot;
      data_owner_q[bi_trk_done_slot[$clog2(BiReqSlots)-1:0]] <= bi_trk_done_entry;
    end
  end

  // Free the request BI slot once the dirty data under its partial write is on media
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_free_valid_q <= 1'b0;
      data_free_slot_q  <= '0;
    end else begin
      data_free_valid_q <= data_valid;
      data_free_slot_q  <= data_slot;
    end
  end

  assign trk_bi_data_free_valid = data_free_valid_q;
  assign trk_bi_data_free_slot  = data_free_slot_q;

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

  // Only the low bits of a tracker index name an entry of this home
  logic unused_tracker;
  assign unused_tracker = ^{pipe_trk_op_p2.source, pipe_trk_op_p2.entry,
                            disp_trk_rd_done_entry, disp_trk_wr_done_entry,
                            buf_trk_fwd_done_entry, pipe_trk_sf_go_p4, shared_q};

endmodule
