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

  // Release snapshot
  output logic [HomeEntries-1:0]             trk_fw_busy,
  output logic [HomeEntries-1:0]             trk_fw_freed,
  output logic [HomeEntries-1:0][LINE_W-1:0] trk_fw_line
);

  localparam int unsigned TrackerBanks = 4;
  localparam int unsigned BankEntries = (HomeEntries + TrackerBanks - 1) / TrackerBanks;
  localparam int unsigned NumBanks = (HomeEntries + BankEntries - 1) / BankEntries;

  // Control state, held in the banks
  trk_state_e [  HomeEntries-1:0]             bank_trk_state;
  logic       [  HomeEntries-1:0]             bank_trk_tail;
  logic       [  HomeEntries-1:0]             bank_trk_has_next;
  logic       [  HomeEntries-1:0][EntryW-1:0] bank_trk_next;
  logic       [  HomeEntries-1:0]             bank_trk_fwd_pending;
  logic       [  HomeEntries-1:0]             bank_trk_fwd_succ;
  logic       [  HomeEntries-1:0]             bank_trk_next_forwarded;
  logic       [  HomeEntries-1:0]             bank_trk_ndr_pending;
  logic       [  HomeEntries-1:0]             bank_trk_drs_pending;
  logic       [  HomeEntries-1:0]             bank_trk_san_pending;
  logic       [  HomeEntries-1:0]             bank_trk_error;
  logic       [  HomeEntries-1:0]             bank_trk_sf_done;
  logic       [  HomeEntries-1:0]             bank_trk_evict;
  logic       [  HomeEntries-1:0]             bank_trk_fresh;
  logic       [  HomeEntries-1:0]             bank_trk_dirty_wr;
  logic       [  HomeEntries-1:0]             bank_trk_poison;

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

  // Payload, written at allocation and held in the banks
  logic       [  HomeEntries-1:0][ HostW-1:0] bank_trk_host;
  logic       [  HomeEntries-1:0][  TagW-1:0] bank_trk_tag;
  opcode_e    [  HomeEntries-1:0]             bank_trk_opcode;
  meta_e      [  HomeEntries-1:0]             bank_trk_meta;
  logic       [  HomeEntries-1:0][LINE_W-1:0] bank_trk_line;
  bg_kind_e   [  HomeEntries-1:0]             bank_trk_bg_kind;
  logic       [  HomeEntries-1:0]             bank_trk_background;
  logic       [  HomeEntries-1:0]             bank_trk_fwd_source;
  logic       [  HomeEntries-1:0]             shared_q;

  logic       [  HomeEntries-1:0]             free_vec;
  logic       [  HomeEntries-1:0]             free_req_vec;
  logic       [  HomeEntries-1:0]             ready_vec;

  // Entries named by each event, in the order of priority of the banks
  logic       [  HomeEntries-1:0]             alloc_sel;
  logic       [  HomeEntries-1:0]             link_sel;
  logic       [  HomeEntries-1:0]             replay_sel;
  logic       [  HomeEntries-1:0]             replay_next_sel;
  logic       [  HomeEntries-1:0]             load_sel;
  logic       [  HomeEntries-1:0]             evt_bank_sf_sel;
  logic       [  HomeEntries-1:0]             evt_bank_evict_sel;
  logic       [  HomeEntries-1:0]             evt_bank_hand_sel;
  logic       [  HomeEntries-1:0]             evt_bank_bi_sel;
  logic       [  HomeEntries-1:0]             evt_bank_wake_sel;
  logic       [  HomeEntries-1:0]             evt_bank_sf_release_sel;
  logic       [  HomeEntries-1:0]             evt_bank_data_sel;
  logic       [  HomeEntries-1:0]             evt_bank_rd_sel;
  logic       [  HomeEntries-1:0]             evt_bank_wr_sel;
  logic       [  HomeEntries-1:0]             evt_bank_derived_sel;
  logic       [  HomeEntries-1:0]             evt_bank_fwd_done_sel;
  logic                                       evt_bank_wr_error;

  // P2 decision
  logic                                       evt_trk_pred_release_p2;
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

  // Decode the state vectors
  always_comb begin
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      free_vec[e]     = (bank_trk_state[e] == TRK_FREE);
      free_req_vec[e] = (bank_trk_state[e] == TRK_FREE) && (e < ReqEntries);
      ready_vec[e]    = (bank_trk_state[e] == TRK_READY);
    end
  end

  assign trk_fw_busy = ~free_vec;

  always_comb begin
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      trk_fw_line[e] = bank_trk_line[e];
    end
  end

  // Compare tails at P0 and pick a free entry at P1
  lpc_tracker_cam #(
    .HOME_ENTRIES(HomeEntries),
    .LINE_W      (LINE_W)
  ) u_cam (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bank_trk_tail          (bank_trk_tail),
    .bank_trk_line          (bank_trk_line),
    .free_req_vec           (free_req_vec),
    .pipe_trk_line_p0       (pipe_trk_line_p0),
    .trk_pipe_hit_p1        (trk_pipe_hit_p1),
    .trk_pipe_hit_entry_p1  (trk_pipe_hit_entry_p1),
    .pipe_trk_alloc_valid_p2(pipe_trk_alloc_valid_p2),
    .pipe_trk_alloc_entry_p2(pipe_trk_alloc_entry_p2),
    .trk_pipe_free_entry_p1 (trk_pipe_free_entry_p1)
  );

  // Decide the new op at P2, seeing releases of this cycle
  assign pred_live = pipe_trk_pred_valid_p2 && bank_trk_tail[pipe_trk_pred_entry_p2] &&
                     !evt_trk_pred_release_p2;
  assign new_host_read = (pipe_trk_op_p2.opcode == OP_RD) && !pipe_trk_background_p2;
  assign alloc_ok = pipe_trk_alloc_valid_p2 && !pipe_trk_denied_p2;
  assign link = alloc_ok && pred_live;
  // A read waits for the write instead while the read buffer has no room for the copy
  always_comb begin
    fwd_room_all                = '0;
    fwd_room_all[NUM_HOSTS-1:0] = buf_trk_fwd_room;
  end

  assign new_fwd_room = fwd_room_all[pipe_trk_op_p2.host];
  assign replay_fwd_room = fwd_room_all[bank_trk_host[bank_trk_next[pipe_trk_replay_entry_p2]]];
  assign fwd_now         = link && new_host_read && bank_trk_fwd_source[pipe_trk_pred_entry_p2] &&
                           (bank_trk_state[pipe_trk_pred_entry_p2] == TRK_ISSUED) && new_fwd_room;
  assign fwd_later       = link && new_host_read && bank_trk_fwd_source[pipe_trk_pred_entry_p2] &&
                           (bank_trk_state[pipe_trk_pred_entry_p2] != TRK_ISSUED);
  assign replay_fwd      = pipe_trk_replay_valid_p2 &&
                           bank_trk_fwd_succ[pipe_trk_replay_entry_p2] && replay_fwd_room;

  assign trk_pipe_start_p2 = alloc_ok && !pred_live;

  // Slot of the dirty data under each partial write, in the next cycle
  logic [HomeEntries-1:0][SlotW-1:0] data_slot_next;

  // Tell P2 how to issue a replayed entry
  // The flags are read at P1 from the next state of the entry and registered,
  // to keep the entry index out of the P2 path. An op held in P1 reads them again.
  assign replay_wbuf_d =
      (dirty_wr_next[pipe_trk_replay_entry_p1] &&
       bank_trk_opcode[pipe_trk_replay_entry_p1] == OP_WRP) ?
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
    .bank_trk_san_pending     (bank_trk_san_pending),
    .ready_vec                (ready_vec),
    .bank_trk_error           (bank_trk_error),
    .bank_trk_background      (bank_trk_background),
    .bank_trk_host            (bank_trk_host),
    .bank_trk_tag             (bank_trk_tag),
    .bank_trk_opcode          (bank_trk_opcode),
    .bank_trk_meta            (bank_trk_meta),
    .bank_trk_line            (bank_trk_line),
    .bank_trk_bg_kind         (bank_trk_bg_kind),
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

  // Decode the P2 events to the entries they name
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
  assign replay_next_sel = entry_select(replay_fwd, bank_trk_next[pipe_trk_replay_entry_p2]);
  assign load_sel = entry_select(replay_load, replay_index);

  // Register completion events and decode the entry each one names
  lpc_tracker_events #(
    .HOME_ENTRIES(HomeEntries),
    .REQ_ENTRIES (ReqEntries),
    .FEATURE_SF  (FEATURE_SF)
  ) u_events (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bank_trk_has_next      (bank_trk_has_next),
    .bank_trk_next          (bank_trk_next),
    .bank_trk_next_forwarded(bank_trk_next_forwarded),
    .bank_trk_dirty_wr      (bank_trk_dirty_wr),
    .bank_trk_evict         (bank_trk_evict),
    .bank_trk_opcode        (bank_trk_opcode),
    .bank_trk_background    (bank_trk_background),
    .pipe_trk_pred_entry_p2 (pipe_trk_pred_entry_p2),
    .evt_trk_pred_release_p2(evt_trk_pred_release_p2),
    .pipe_trk_sf_valid_p4   (pipe_trk_sf_valid_p4),
    .pipe_trk_sf_entry_p4   (pipe_trk_sf_entry_p4),
    .pipe_trk_sf_bi_p4      (pipe_trk_sf_bi_p4),
    .pipe_trk_sf_park_p4    (pipe_trk_sf_park_p4),
    .pipe_trk_sf_stale_p4   (pipe_trk_sf_stale_p4),
    .pipe_trk_sf_handover_p4(pipe_trk_sf_handover_p4),
    .pipe_trk_hand_entry_p4 (pipe_trk_hand_entry_p4),
    .pipe_trk_evict_alloc_p4(pipe_trk_evict_alloc_p4),
    .pipe_trk_evict_entry_p4(pipe_trk_evict_entry_p4),
    .bi_trk_done_valid      (bi_trk_done_valid),
    .bi_trk_done_entry      (bi_trk_done_entry),
    .bi_trk_done_dirty      (bi_trk_done_dirty),
    .bi_trk_done_evict      (bi_trk_done_evict),
    .bi_trk_done_hand_entry (bi_trk_done_hand_entry),
    .bi_trk_done_slot       (bi_trk_done_slot),
    .bi_trk_wake_valid      (bi_trk_wake_valid),
    .bi_trk_wake_entry      (bi_trk_wake_entry),
    .trk_bi_evict_free_valid(trk_bi_evict_free_valid),
    .trk_bi_evict_free_slot (trk_bi_evict_free_slot),
    .trk_bi_data_free_valid (trk_bi_data_free_valid),
    .trk_bi_data_free_slot  (trk_bi_data_free_slot),
    .disp_trk_rd_done_valid (disp_trk_rd_done_valid),
    .disp_trk_rd_done_entry (disp_trk_rd_done_entry),
    .disp_trk_wr_done_valid (disp_trk_wr_done_valid),
    .disp_trk_wr_done_entry (disp_trk_wr_done_entry),
    .disp_trk_wr_done_error (disp_trk_wr_done_error),
    .buf_trk_fwd_done_valid (buf_trk_fwd_done_valid),
    .buf_trk_fwd_done_entry (buf_trk_fwd_done_entry),
    .evt_bank_sf_sel        (evt_bank_sf_sel),
    .evt_bank_evict_sel     (evt_bank_evict_sel),
    .evt_bank_hand_sel      (evt_bank_hand_sel),
    .evt_bank_bi_sel        (evt_bank_bi_sel),
    .evt_bank_wake_sel      (evt_bank_wake_sel),
    .evt_bank_sf_release_sel(evt_bank_sf_release_sel),
    .evt_bank_data_sel      (evt_bank_data_sel),
    .evt_bank_rd_sel        (evt_bank_rd_sel),
    .evt_bank_wr_sel        (evt_bank_wr_sel),
    .evt_bank_derived_sel   (evt_bank_derived_sel),
    .evt_bank_fwd_done_sel  (evt_bank_fwd_done_sel),
    .evt_bank_wr_error      (evt_bank_wr_error)
  );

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
      .evt_bank_sf_sel        (evt_bank_sf_sel[Last:First]),
      .evt_bank_evict_sel     (evt_bank_evict_sel[Last:First]),
      .evt_bank_hand_sel      (evt_bank_hand_sel[Last:First]),
      .evt_bank_bi_sel        (evt_bank_bi_sel[Last:First]),
      .evt_bank_wake_sel      (evt_bank_wake_sel[Last:First]),
      .evt_bank_sf_release_sel(evt_bank_sf_release_sel[Last:First]),
      .evt_bank_data_sel      (evt_bank_data_sel[Last:First]),
      .evt_bank_rd_sel        (evt_bank_rd_sel[Last:First]),
      .evt_bank_wr_sel        (evt_bank_wr_sel[Last:First]),
      .evt_bank_derived_sel   (evt_bank_derived_sel[Last:First]),
      .evt_bank_fwd_done_sel  (evt_bank_fwd_done_sel[Last:First]),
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
      .evt_bank_wr_error      (evt_bank_wr_error),
      .ndr_grant              (ndr_grant[Last:First]),
      .drs_grant              (drs_grant[Last:First]),
      .san_grant              (san_grant[Last:First]),
      .bank_trk_state         (bank_trk_state[Last:First]),
      .bank_trk_tail          (bank_trk_tail[Last:First]),
      .bank_trk_has_next      (bank_trk_has_next[Last:First]),
      .bank_trk_next          (bank_trk_next[Last:First]),
      .bank_trk_fwd_pending   (bank_trk_fwd_pending[Last:First]),
      .bank_trk_fwd_succ      (bank_trk_fwd_succ[Last:First]),
      .bank_trk_next_forwarded(bank_trk_next_forwarded[Last:First]),
      .bank_trk_ndr_pending   (bank_trk_ndr_pending[Last:First]),
      .bank_trk_drs_pending   (bank_trk_drs_pending[Last:First]),
      .bank_trk_san_pending   (bank_trk_san_pending[Last:First]),
      .bank_trk_error         (bank_trk_error[Last:First]),
      .bank_trk_sf_done       (bank_trk_sf_done[Last:First]),
      .bank_trk_evict         (bank_trk_evict[Last:First]),
      .bank_trk_fresh         (bank_trk_fresh[Last:First]),
      .bank_trk_dirty_wr      (bank_trk_dirty_wr[Last:First]),
      .bank_trk_poison        (bank_trk_poison[Last:First]),
      .trk_fw_freed           (trk_fw_freed[Last:First]),
      .ndr_pending_next       (ndr_pending_next[Last:First]),
      .drs_pending_next       (drs_pending_next[Last:First]),
      .sf_done_next           (sf_done_next[Last:First]),
      .dirty_wr_next          (dirty_wr_next[Last:First]),
      .poison_next            (poison_next[Last:First]),
      .evict_next             (evict_next[Last:First]),
      .fresh_next             (fresh_next[Last:First]),
      .data_slot_next         (data_slot_next[Last:First]),
      .bank_trk_host          (bank_trk_host[Last:First]),
      .bank_trk_tag           (bank_trk_tag[Last:First]),
      .bank_trk_opcode        (bank_trk_opcode[Last:First]),
      .bank_trk_meta          (bank_trk_meta[Last:First]),
      .bank_trk_line          (bank_trk_line[Last:First]),
      .bank_trk_bg_kind       (bank_trk_bg_kind[Last:First]),
      .bank_trk_background    (bank_trk_background[Last:First]),
      .bank_trk_fwd_source    (bank_trk_fwd_source[Last:First])
    );
  end

  // Keep the shared bit for the checker alone, so synthesis drops it
  always_ff @(posedge clk) begin
    if (pipe_trk_alloc_valid_p2) begin
      shared_q[pipe_trk_alloc_entry_p2] <= pipe_trk_shared_p2 || pipe_trk_evict_p2;
    end
  end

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
        fwd_dst_q <= bank_trk_next[pipe_trk_replay_entry_p2];
      end
    end
  end

  assign trk_fwd_valid  = fwd_go_q;
  assign trk_fwd.source = TrackerIndexW'(fwd_src_q);
  assign trk_fwd.host   = bank_trk_host[fwd_dst_q];
  assign trk_fwd.tag    = bank_trk_tag[fwd_dst_q];

  // Count free entries for the arbiter
  lpc_tracker_count #(
    .HOME_ENTRIES(HomeEntries),
    .REQ_ENTRIES (ReqEntries)
  ) u_count (
    .clk               (clk),
    .rst_n             (rst_n),
    .free_req_vec      (free_req_vec),
    .trk_arb_free_count(trk_arb_free_count)
  );

  // Unused bits and checker-only state
  logic unused_tracker;
  assign unused_tracker = ^{
    pipe_trk_op_p2.source,
    pipe_trk_op_p2.entry,
    disp_trk_rd_done_entry,
    disp_trk_wr_done_entry,
    buf_trk_fwd_done_entry,
    pipe_trk_sf_go_p4,
    shared_q,
    bank_trk_fwd_pending,
    bank_trk_ndr_pending,
    bank_trk_drs_pending,
    bank_trk_sf_done,
    bank_trk_fresh,
    bank_trk_poison
  };

endmodule
