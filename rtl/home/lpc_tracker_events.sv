// Tracker completion events

module lpc_tracker_events
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES = 68,
  parameter  int unsigned REQ_ENTRIES  = 64,
  parameter  bit          FEATURE_SF   = 1'b0,
  localparam int unsigned HomeEntries  = HOME_ENTRIES,
  localparam int unsigned ReqEntries   = REQ_ENTRIES,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES),
  localparam int unsigned SlotW        = $clog2(BiSlots)
) (
  input logic clk,
  input logic rst_n,

  // Entry state of the banks
  input logic    [HomeEntries-1:0]             bank_trk_has_next,
  input logic    [HomeEntries-1:0][EntryW-1:0] bank_trk_next,
  input logic    [HomeEntries-1:0]             bank_trk_next_forwarded,
  input logic    [HomeEntries-1:0]             bank_trk_dirty_wr,
  input logic    [HomeEntries-1:0]             bank_trk_evict,
  input opcode_e [HomeEntries-1:0]             bank_trk_opcode,
  input logic    [HomeEntries-1:0]             bank_trk_background,

  // Predecessor of the op in P2
  input  logic [EntryW-1:0] pipe_trk_pred_entry_p2,
  output logic              evt_trk_pred_release_p2,

  // Snoop-filter outcome of the op that had its turn at P3, one cycle later
  input logic              pipe_trk_sf_valid_p4,
  input logic [EntryW-1:0] pipe_trk_sf_entry_p4,
  input logic              pipe_trk_sf_bi_p4,
  input logic              pipe_trk_sf_park_p4,
  input logic              pipe_trk_sf_stale_p4,
  input logic              pipe_trk_sf_handover_p4,
  input logic [EntryW-1:0] pipe_trk_hand_entry_p4,
  input logic              pipe_trk_evict_alloc_p4,
  input logic [EntryW-1:0] pipe_trk_evict_entry_p4,

  // BI engine
  input  logic              bi_trk_done_valid,
  input  logic [EntryW-1:0] bi_trk_done_entry,
  input  logic              bi_trk_done_dirty,
  input  logic              bi_trk_done_evict,
  input  logic [EntryW-1:0] bi_trk_done_hand_entry,
  input  logic [ SlotW-1:0] bi_trk_done_slot,
  input  logic              bi_trk_wake_valid,
  input  logic [EntryW-1:0] bi_trk_wake_entry,
  output logic              trk_bi_evict_free_valid,
  output logic [ SlotW-1:0] trk_bi_evict_free_slot,
  output logic              trk_bi_data_free_valid,
  output logic [ SlotW-1:0] trk_bi_data_free_slot,

  // Media side completions
  input logic                     disp_trk_rd_done_valid,
  input logic [TrackerIndexW-1:0] disp_trk_rd_done_entry,
  input logic                     disp_trk_wr_done_valid,
  input logic [TrackerIndexW-1:0] disp_trk_wr_done_entry,
  input logic                     disp_trk_wr_done_error,
  input logic                     buf_trk_fwd_done_valid,
  input logic [TrackerIndexW-1:0] buf_trk_fwd_done_entry,

  // Entries named by each event, and the registered B response
  output logic [HomeEntries-1:0] evt_bank_sf_sel,
  output logic [HomeEntries-1:0] evt_bank_evict_sel,
  output logic [HomeEntries-1:0] evt_bank_hand_sel,
  output logic [HomeEntries-1:0] evt_bank_bi_sel,
  output logic [HomeEntries-1:0] evt_bank_wake_sel,
  output logic [HomeEntries-1:0] evt_bank_sf_release_sel,
  output logic [HomeEntries-1:0] evt_bank_data_sel,
  output logic [HomeEntries-1:0] evt_bank_rd_sel,
  output logic [HomeEntries-1:0] evt_bank_wr_sel,
  output logic [HomeEntries-1:0] evt_bank_derived_sel,
  output logic [HomeEntries-1:0] evt_bank_fwd_done_sel,
  output logic                   evt_bank_wr_error
);

  // Snoop-filter release events
  logic                                 sf_rel_valid;
  logic                                 sf_rel_next_valid;
  logic                                 bi_rel_valid;
  logic                                 bi_rel_next_valid;
  logic                                 bi_take_dirty;
  logic                                 evict_free_valid_d;
  logic [       EntryW-1:0]             evict_free_entry_d;
  logic                                 evict_free_valid_q;
  logic [       EntryW-1:0]             evict_free_entry_q;

  // Completion events
  logic                                 rd_valid;
  logic [       EntryW-1:0]             rd_entry;
  logic                                 wr_seen;
  logic [TrackerIndexW-1:0]             wr_index;
  logic                                 wr_valid;
  logic                                 data_valid;
  logic [        SlotW-1:0]             data_slot;
  logic [   BiReqSlots-1:0][EntryW-1:0] data_owner_q;
  logic                                 data_free_valid_q;
  logic [        SlotW-1:0]             data_free_slot_q;
  logic [       EntryW-1:0]             wr_entry;
  logic                                 fwd_done_valid;
  logic [       EntryW-1:0]             fwd_done_entry;
  logic                                 derived_valid_q;
  logic [       EntryW-1:0]             derived_entry_q;
  logic                                 derived_valid_d;
  logic [       EntryW-1:0]             derived_entry_d;

  logic                                 rd_next_valid;
  logic                                 rd_fail_valid;
  logic                                 rd_fail_next_valid;
  logic                                 wr_next_valid;
  logic                                 wr_next_forwarded;
  logic                                 wr_next_wake_valid;
  logic                                 derived_next_valid;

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
      evt_bank_wr_error <= 1'b0;
    end else if (disp_trk_wr_done_valid) begin
      wr_entry <= disp_trk_wr_done_entry[EntryW-1:0];
      wr_index <= disp_trk_wr_done_entry;
      evt_bank_wr_error <= disp_trk_wr_done_error;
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

  assign rd_next_valid = rd_valid && bank_trk_has_next[rd_entry];
  // A read whose dirty data got a B error ends there, with a poisoned DRS
  assign rd_fail_valid = FEATURE_SF && wr_valid && bank_trk_dirty_wr[wr_entry] &&
                         !bank_trk_evict[wr_entry] && evt_bank_wr_error;
  assign rd_fail_next_valid = rd_fail_valid && bank_trk_has_next[wr_entry];
  assign wr_next_valid = wr_valid && (!bank_trk_dirty_wr[wr_entry] || bank_trk_evict[wr_entry]) &&
                         bank_trk_has_next[wr_entry];
  // A stale writeback and an eviction that hands over at its turn release at once
  assign sf_rel_valid = FEATURE_SF && pipe_trk_sf_valid_p4 &&
                        (pipe_trk_sf_stale_p4 || pipe_trk_sf_handover_p4);
  assign sf_rel_next_valid = sf_rel_valid && bank_trk_has_next[pipe_trk_sf_entry_p4];

  // An eviction that got no dirty data releases at the end of its BI phase
  assign bi_rel_valid = bi_trk_done_valid && bi_trk_done_evict && !bi_trk_done_dirty;
  assign bi_rel_next_valid = bi_rel_valid && bank_trk_has_next[bi_trk_done_entry];
  assign wr_next_forwarded = bank_trk_next_forwarded[wr_entry];
  assign derived_next_valid = derived_valid_q && bank_trk_has_next[derived_entry_q];
  assign wr_next_wake_valid = wr_next_valid && !wr_next_forwarded;

  // Release a forwarded read one cycle after its source write
  assign derived_valid_d = wr_next_valid && wr_next_forwarded;
  assign derived_entry_d = bank_trk_next[wr_entry];

  // Tell P2 whether its predecessor is released in this cycle
  assign evt_trk_pred_release_p2 =
    (rd_valid && (rd_entry == pipe_trk_pred_entry_p2)) ||
    (wr_valid && (!bank_trk_dirty_wr[wr_entry] || bank_trk_evict[wr_entry]) &&
     (wr_entry == pipe_trk_pred_entry_p2)) ||
    (rd_fail_valid && (wr_entry == pipe_trk_pred_entry_p2)) ||
    (derived_valid_q && (derived_entry_q == pipe_trk_pred_entry_p2)) ||
    (sf_rel_valid && (pipe_trk_sf_entry_p4 == pipe_trk_pred_entry_p2)) ||
    (bi_rel_valid && (bi_trk_done_entry == pipe_trk_pred_entry_p2));

  // Decode each event to the entry it names
  function automatic logic [HomeEntries-1:0] entry_select(logic valid, logic [EntryW-1:0] entry);
    logic [HomeEntries-1:0] select;
    for (int unsigned e = 0; e < HomeEntries; e++) begin
      select[e] = valid && (entry == EntryW'(e));
    end
    return select;
  endfunction

  assign evt_bank_sf_sel = entry_select(FEATURE_SF && pipe_trk_sf_valid_p4, pipe_trk_sf_entry_p4);
  assign evt_bank_evict_sel = entry_select(
    FEATURE_SF && pipe_trk_evict_alloc_p4, pipe_trk_evict_entry_p4
  );
  assign evt_bank_hand_sel = entry_select(
    FEATURE_SF && pipe_trk_sf_valid_p4 && pipe_trk_sf_handover_p4, pipe_trk_hand_entry_p4
  ) | entry_select(
    FEATURE_SF && bi_trk_done_valid && bi_trk_done_evict, bi_trk_done_hand_entry
  );
  assign evt_bank_bi_sel = entry_select(FEATURE_SF && bi_trk_done_valid, bi_trk_done_entry);
  assign evt_bank_sf_release_sel = entry_select(sf_rel_valid, pipe_trk_sf_entry_p4);
  assign evt_bank_data_sel = entry_select(
    data_valid, data_owner_q[data_slot[$clog2(BiReqSlots)-1:0]]
  );
  assign evt_bank_rd_sel = entry_select(rd_valid, rd_entry);
  assign evt_bank_wr_sel = entry_select(wr_valid, wr_entry);
  assign evt_bank_derived_sel = entry_select(derived_valid_q, derived_entry_q);
  assign evt_bank_fwd_done_sel = entry_select(fwd_done_valid, fwd_done_entry);

  // Wake entries held for a BI slot and the successors of released entries
  assign evt_bank_wake_sel = entry_select(
    FEATURE_SF && bi_trk_wake_valid, bi_trk_wake_entry
  ) | entry_select(
    sf_rel_next_valid, bank_trk_next[pipe_trk_sf_entry_p4]
  ) | entry_select(
    bi_rel_next_valid, bank_trk_next[bi_trk_done_entry]
  ) | entry_select(
    rd_next_valid, bank_trk_next[rd_entry]
  ) | entry_select(
    rd_fail_next_valid, bank_trk_next[wr_entry]
  ) | entry_select(
    wr_next_wake_valid, bank_trk_next[wr_entry]
  ) | entry_select(
    derived_next_valid, bank_trk_next[derived_entry_q]
  );

  // Free an eviction entry at a hand-over, at a clean BI end or at its B response
  assign bi_take_dirty = bi_trk_done_dirty &&
                         (bank_trk_opcode[bi_trk_done_entry] != OP_WR || bi_trk_done_evict) &&
                         !bank_trk_background[bi_trk_done_entry];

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
    if (wr_valid && bank_trk_evict[wr_entry]) begin
      evict_free_valid_d = 1'b1;
      evict_free_entry_d = wr_entry;
    end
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

  // Remember where the dirty data under a partial write waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_owner_q <= '0;
    end else if (FEATURE_SF && bi_trk_done_valid && bi_trk_done_dirty && !bi_trk_done_evict &&
                 bank_trk_opcode[bi_trk_done_entry] == OP_WRP) begin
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
  assign trk_bi_evict_free_slot  = SlotW'(BiReqSlots) +
                                   SlotW'(evict_free_entry_q - EntryW'(ReqEntries));

  // Unused bits of the entry and slot indices
  logic unused_events;
  assign unused_events = ^{disp_trk_rd_done_entry, buf_trk_fwd_done_entry, bi_trk_done_slot};

endmodule
