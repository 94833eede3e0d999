// Tracker entry bank

module lpc_tracker_bank
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES = 64,
  parameter  int unsigned BANK_ENTRIES = 16,
  parameter  int unsigned LINE_W       = 32,
  parameter  bit          FEATURE_SF   = 1'b0,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES),
  localparam int unsigned SlotW        = $clog2(BiSlots)
) (
  input logic clk,
  input logic rst_n,

  // Entries of this bank named by each event of the cycle, in the order of
  // the tracker's priority
  input logic [BANK_ENTRIES-1:0] alloc_sel,
  input logic [BANK_ENTRIES-1:0] link_sel,
  input logic [BANK_ENTRIES-1:0] replay_sel,
  input logic [BANK_ENTRIES-1:0] replay_next_sel,
  input logic [BANK_ENTRIES-1:0] load_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_sf_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_evict_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_hand_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_bi_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_wake_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_sf_release_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_data_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_rd_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_wr_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_derived_sel,
  input logic [BANK_ENTRIES-1:0] evt_bank_fwd_done_sel,

  // Allocation and link at P2, with the decisions of the tracker
  input logic     [EntryW-1:0] pipe_trk_alloc_entry_p2,
  input home_op_t              pipe_trk_op_p2,
  input logic                  pipe_trk_background_p2,
  input logic                  pipe_trk_denied_p2,
  input logic                  pipe_trk_shared_p2,
  input logic                  pipe_trk_evict_p2,
  input logic                  pred_live,
  input logic                  fwd_now,
  input logic                  fwd_later,
  input logic                  replay_fwd,

  // Snoop-filter outcome, eviction entries and BI ends
  input logic              pipe_trk_sf_bi_p4,
  input logic              pipe_trk_sf_park_p4,
  input logic              pipe_trk_sf_stale_p4,
  input logic              pipe_trk_sf_handover_p4,
  input logic [LINE_W-1:0] pipe_trk_evict_line_p4,
  input logic              bi_trk_done_dirty,
  input logic              bi_trk_done_poison,
  input logic              bi_trk_done_evict,
  input logic [ SlotW-1:0] bi_trk_done_slot,

  // Registered B response
  input logic evt_bank_wr_error,

  // Sent responses
  input logic [BANK_ENTRIES-1:0] ndr_grant,
  input logic [BANK_ENTRIES-1:0] drs_grant,
  input logic [BANK_ENTRIES-1:0] san_grant,

  // Control state
  output trk_state_e [BANK_ENTRIES-1:0]             bank_trk_state,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_tail,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_has_next,
  output logic       [BANK_ENTRIES-1:0][EntryW-1:0] bank_trk_next,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_fwd_pending,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_fwd_succ,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_next_forwarded,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_ndr_pending,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_drs_pending,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_san_pending,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_error,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_sf_done,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_evict,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_fresh,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_dirty_wr,
  output logic       [BANK_ENTRIES-1:0]             bank_trk_poison,
  output logic       [BANK_ENTRIES-1:0]             trk_fw_freed,

  // Control state of the next cycle, read by the response pick and the
  // replay flags so that they start from flops
  output logic [BANK_ENTRIES-1:0]            ndr_pending_next,
  output logic [BANK_ENTRIES-1:0]            drs_pending_next,
  output logic [BANK_ENTRIES-1:0]            sf_done_next,
  output logic [BANK_ENTRIES-1:0]            dirty_wr_next,
  output logic [BANK_ENTRIES-1:0]            poison_next,
  output logic [BANK_ENTRIES-1:0]            evict_next,
  output logic [BANK_ENTRIES-1:0]            fresh_next,
  output logic [BANK_ENTRIES-1:0][SlotW-1:0] data_slot_next,

  // Payload
  output logic     [BANK_ENTRIES-1:0][ HostW-1:0] bank_trk_host,
  output logic     [BANK_ENTRIES-1:0][  TagW-1:0] bank_trk_tag,
  output opcode_e  [BANK_ENTRIES-1:0]             bank_trk_opcode,
  output meta_e    [BANK_ENTRIES-1:0]             bank_trk_meta,
  output logic     [BANK_ENTRIES-1:0][LINE_W-1:0] bank_trk_line,
  output bg_kind_e [BANK_ENTRIES-1:0]             bank_trk_bg_kind,
  output logic     [BANK_ENTRIES-1:0]             bank_trk_background,
  output logic     [BANK_ENTRIES-1:0]             bank_trk_fwd_source
);

  // Entry flops
  trk_state_e [BANK_ENTRIES-1:0]             state_q;
  logic       [BANK_ENTRIES-1:0]             tail_q;
  logic       [BANK_ENTRIES-1:0]             has_next_q;
  logic       [BANK_ENTRIES-1:0][EntryW-1:0] next_q;
  logic       [BANK_ENTRIES-1:0]             fwd_pending_q;
  logic       [BANK_ENTRIES-1:0]             fwd_succ_q;
  logic       [BANK_ENTRIES-1:0]             next_forwarded_q;
  logic       [BANK_ENTRIES-1:0]             ndr_pending_q;
  logic       [BANK_ENTRIES-1:0]             drs_pending_q;
  logic       [BANK_ENTRIES-1:0]             san_pending_q;
  logic       [BANK_ENTRIES-1:0]             error_q;
  logic       [BANK_ENTRIES-1:0]             sf_done_q;
  logic       [BANK_ENTRIES-1:0]             evict_q;
  logic       [BANK_ENTRIES-1:0]             fresh_q;
  logic       [BANK_ENTRIES-1:0]             dirty_wr_q;
  logic       [BANK_ENTRIES-1:0]             poison_q;
  logic       [BANK_ENTRIES-1:0][ HostW-1:0] host_q;
  logic       [BANK_ENTRIES-1:0][  TagW-1:0] tag_q;
  opcode_e    [BANK_ENTRIES-1:0]             opcode_q;
  meta_e      [BANK_ENTRIES-1:0]             meta_q;
  logic       [BANK_ENTRIES-1:0][LINE_W-1:0] line_q;
  bg_kind_e   [BANK_ENTRIES-1:0]             bg_kind_q;
  logic       [BANK_ENTRIES-1:0]             background_q;
  logic       [BANK_ENTRIES-1:0]             fwd_source_q;

  trk_state_e [BANK_ENTRIES-1:0]             state_d;
  logic       [BANK_ENTRIES-1:0]             tail_d;
  logic       [BANK_ENTRIES-1:0]             has_next_d;
  logic       [BANK_ENTRIES-1:0][EntryW-1:0] next_d;
  logic       [BANK_ENTRIES-1:0]             fwd_pending_d;
  logic       [BANK_ENTRIES-1:0]             fwd_succ_d;
  logic       [BANK_ENTRIES-1:0]             next_forwarded_d;
  logic       [BANK_ENTRIES-1:0]             ndr_pending_d;
  logic       [BANK_ENTRIES-1:0]             drs_pending_d;
  logic       [BANK_ENTRIES-1:0]             san_pending_d;
  logic       [BANK_ENTRIES-1:0]             error_d;
  logic       [BANK_ENTRIES-1:0]             sf_done_d;
  logic       [BANK_ENTRIES-1:0]             evict_d;
  logic       [BANK_ENTRIES-1:0]             fresh_d;
  logic       [BANK_ENTRIES-1:0]             dirty_wr_d;
  logic       [BANK_ENTRIES-1:0]             poison_d;
  logic       [BANK_ENTRIES-1:0]             update;
  logic       [BANK_ENTRIES-1:0]             data_slot_write;
  logic       [BANK_ENTRIES-1:0][ SlotW-1:0] data_slot_q;

  // Next entry state
  // Each entry has a process of its own, because Yosys took over half an hour to
  // convert one process for a bank of 510 entries. A later update of a cycle wins.
  for (genvar e = 0; e < BANK_ENTRIES; e++) begin : g_entry
    trk_state_e              entry_state_d;
    logic                    entry_tail_d;
    logic                    entry_has_next_d;
    logic       [EntryW-1:0] entry_next_d;
    logic                    entry_fwd_pending_d;
    logic                    entry_fwd_succ_d;
    logic                    entry_next_forwarded_d;
    logic                    entry_ndr_pending_d;
    logic                    entry_drs_pending_d;
    logic                    entry_san_pending_d;
    logic                    entry_error_d;
    logic                    entry_sf_done_d;
    logic                    entry_evict_d;
    logic                    entry_fresh_d;
    logic                    entry_dirty_wr_d;
    logic                    entry_poison_d;

    always_comb begin
      entry_state_d          = state_q[e];
      entry_tail_d           = tail_q[e];
      entry_has_next_d       = has_next_q[e];
      entry_next_d           = next_q[e];
      entry_fwd_pending_d    = fwd_pending_q[e];
      entry_fwd_succ_d       = fwd_succ_q[e];
      entry_next_forwarded_d = next_forwarded_q[e];
      entry_ndr_pending_d    = ndr_pending_q[e];
      entry_drs_pending_d    = drs_pending_q[e];
      entry_san_pending_d    = san_pending_q[e];
      entry_error_d          = error_q[e];
      entry_sf_done_d        = sf_done_q[e];
      entry_evict_d          = evict_q[e];
      entry_fresh_d          = fresh_q[e];
      entry_dirty_wr_d       = dirty_wr_q[e];
      entry_poison_d         = poison_q[e];

      // Allocate the new entry, or link a new eviction
      if (alloc_sel[e]) begin
        entry_sf_done_d        = 1'b0;
        entry_evict_d          = pipe_trk_evict_p2;
        entry_fresh_d          = 1'b0;
        entry_dirty_wr_d       = 1'b0;
        entry_poison_d         = 1'b0;
        entry_tail_d           = !pipe_trk_denied_p2;
        entry_has_next_d       = 1'b0;
        entry_fwd_pending_d    = 1'b0;
        entry_fwd_succ_d       = 1'b0;
        entry_next_forwarded_d = 1'b0;
        entry_san_pending_d    = 1'b0;
        entry_error_d          = pipe_trk_denied_p2;
        entry_ndr_pending_d    = pipe_trk_denied_p2 && (pipe_trk_op_p2.opcode != OP_RD);
        entry_drs_pending_d    = pipe_trk_denied_p2 && (pipe_trk_op_p2.opcode == OP_RD);
        if (pipe_trk_denied_p2) begin
          entry_state_d = TRK_DENIED;
        end else if (!pred_live) begin
          entry_state_d = TRK_ISSUED;
        end else if (fwd_now) begin
          entry_state_d = TRK_FWD;
        end else begin
          entry_state_d = TRK_WAIT;
        end
      end

      // Link behind the live tail
      if (link_sel[e]) begin
        entry_tail_d     = 1'b0;
        entry_has_next_d = 1'b1;
        entry_next_d     = pipe_trk_alloc_entry_p2;
        if (fwd_now) begin
          entry_fwd_pending_d    = 1'b1;
          entry_next_forwarded_d = 1'b1;
        end
        if (fwd_later) begin
          entry_fwd_succ_d = 1'b1;
        end
      end

      // Issue a replayed entry and forward its waiting successor
      if (replay_sel[e]) begin
        entry_state_d    = TRK_ISSUED;
        entry_fwd_succ_d = 1'b0;
        if (replay_fwd) begin
          entry_fwd_pending_d    = 1'b1;
          entry_next_forwarded_d = 1'b1;
        end
      end
      if (replay_next_sel[e]) begin
        entry_state_d = TRK_FWD;
      end

      // Move the picked entry to the replay head
      if (load_sel[e]) begin
        entry_state_d = TRK_REPLAY;
      end

      // Apply the snoop-filter outcome of the op that had its turn
      if (evt_bank_sf_sel[e]) begin
        if (pipe_trk_sf_bi_p4) begin
          entry_state_d = TRK_BI;
        end else if (pipe_trk_sf_park_p4) begin
          entry_state_d = TRK_PARK;
        end else if (pipe_trk_sf_stale_p4) begin
          entry_state_d       = TRK_DONE;
          entry_ndr_pending_d = 1'b1;
        end else if (pipe_trk_sf_handover_p4) begin
          entry_state_d = TRK_DONE;
        end else begin
          entry_sf_done_d = 1'b1;
        end
      end

      // Reserve an eviction entry, which links at its own P2
      if (evt_bank_evict_sel[e]) begin
        entry_state_d          = TRK_READY;
        entry_evict_d          = 1'b1;
        entry_fresh_d          = 1'b1;
        entry_sf_done_d        = 1'b0;
        entry_tail_d           = 1'b0;
        entry_has_next_d       = 1'b0;
        entry_dirty_wr_d       = 1'b0;
        entry_poison_d         = 1'b0;
        entry_fwd_succ_d       = 1'b0;
        entry_fwd_pending_d    = 1'b0;
        entry_next_forwarded_d = 1'b0;
        entry_ndr_pending_d    = 1'b0;
        entry_drs_pending_d    = 1'b0;
        entry_san_pending_d    = 1'b0;
        entry_error_d          = 1'b0;
      end

      // Hand the way to the parked entry at the end of an eviction
      if (evt_bank_hand_sel[e]) begin
        entry_state_d = TRK_READY;
      end

      // End a BI phase: replay the owner with its snoop-filter turn done
      if (evt_bank_bi_sel[e]) begin
        entry_sf_done_d = 1'b1;
        if (bi_trk_done_dirty && (opcode_q[e] != OP_WR || bi_trk_done_evict) &&
            !background_q[e]) begin
          entry_dirty_wr_d = 1'b1;
          entry_poison_d   = bi_trk_done_poison;
          entry_state_d    = TRK_READY;
        end else if (bi_trk_done_evict) begin
          entry_state_d    = TRK_DONE;
          entry_tail_d     = 1'b0;
          entry_has_next_d = 1'b0;
        end else begin
          entry_state_d = TRK_READY;
        end
      end

      // Release at a stale writeback or a clean hand-over
      if (evt_bank_sf_release_sel[e]) begin
        entry_tail_d     = 1'b0;
        entry_has_next_d = 1'b0;
      end

      // Wake entries held for a BI slot and successors of released entries
      if (evt_bank_wake_sel[e]) begin
        entry_state_d = TRK_READY;
      end

      // Write the partial write after its dirty data
      // Only the dirty data carries its poison, because a host write never does.
      if (evt_bank_data_sel[e]) begin
        entry_dirty_wr_d = 1'b0;
        entry_poison_d   = 1'b0;
        entry_state_d    = TRK_READY;
      end

      // Read the line again after the dirty data of a read reached media
      if (evt_bank_wr_sel[e] && dirty_wr_q[e] && !evict_q[e] && !evt_bank_wr_error) begin
        entry_dirty_wr_d = 1'b0;
        entry_state_d    = TRK_READY;
      end

      // Release a read whose dirty data media refused
      // It is answered with poison, because a second read would return the data
      // that the BIRSP replaced.
      if (FEATURE_SF && evt_bank_wr_sel[e] && dirty_wr_q[e] && !evict_q[e] &&
          evt_bank_wr_error) begin
        entry_dirty_wr_d    = 1'b0;
        entry_tail_d        = 1'b0;
        entry_has_next_d    = 1'b0;
        entry_fwd_succ_d    = 1'b0;
        entry_state_d       = TRK_DONE;
        entry_error_d       = 1'b1;
        entry_drs_pending_d = 1'b1;
      end

      // Release a read whose data is in the read buffer
      if (evt_bank_rd_sel[e]) begin
        entry_tail_d     = 1'b0;
        entry_has_next_d = 1'b0;
        entry_fwd_succ_d = 1'b0;
        if (background_q[e]) begin
          entry_state_d       = TRK_DONE;
          entry_san_pending_d = 1'b1;
        end else begin
          entry_state_d = TRK_FREE;
        end
      end

      // Release a write at its B response, and an eviction without a response
      if (evt_bank_wr_sel[e] && (!dirty_wr_q[e] || evict_q[e])) begin
        entry_tail_d     = 1'b0;
        entry_has_next_d = 1'b0;
        entry_fwd_succ_d = 1'b0;
        entry_state_d    = TRK_DONE;
        entry_error_d    = evt_bank_wr_error;
        if (!evict_q[e]) begin
          if (background_q[e]) begin
            entry_san_pending_d = 1'b1;
          end else begin
            entry_ndr_pending_d = 1'b1;
          end
        end
      end

      // Release and free a forwarded read
      if (evt_bank_derived_sel[e]) begin
        entry_tail_d     = 1'b0;
        entry_has_next_d = 1'b0;
        entry_state_d    = TRK_FREE;
      end

      // Clear sent responses and finished forwards
      entry_ndr_pending_d = entry_ndr_pending_d && !ndr_grant[e];
      entry_drs_pending_d = entry_drs_pending_d && !drs_grant[e];
      entry_san_pending_d = entry_san_pending_d && !san_grant[e];
      if (evt_bank_fwd_done_sel[e]) begin
        entry_fwd_pending_d = 1'b0;
      end

      // Free finished entries, whose chain links were cleared at their release
      if ((entry_state_d == TRK_DONE || entry_state_d == TRK_DENIED) && !entry_ndr_pending_d &&
          !entry_drs_pending_d && !entry_san_pending_d && !entry_fwd_pending_d) begin
        entry_state_d = TRK_FREE;
      end
    end

    assign state_d[e]          = entry_state_d;
    assign tail_d[e]           = entry_tail_d;
    assign has_next_d[e]       = entry_has_next_d;
    assign next_d[e]           = entry_next_d;
    assign fwd_pending_d[e]    = entry_fwd_pending_d;
    assign fwd_succ_d[e]       = entry_fwd_succ_d;
    assign next_forwarded_d[e] = entry_next_forwarded_d;
    assign ndr_pending_d[e]    = entry_ndr_pending_d;
    assign drs_pending_d[e]    = entry_drs_pending_d;
    assign san_pending_d[e]    = entry_san_pending_d;
    assign error_d[e]          = entry_error_d;
    assign sf_done_d[e]        = entry_sf_done_d;
    assign evict_d[e]          = entry_evict_d;
    assign fresh_d[e]          = entry_fresh_d;
    assign dirty_wr_d[e]       = entry_dirty_wr_d;
    assign poison_d[e]         = entry_poison_d;
  end

  // Report freed entries
  // The port comes from a flop because the free check sits behind the replay,
  // forward and completion decisions of the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_fw_freed <= '0;
    end else begin
      for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
        trk_fw_freed[e] <= (state_q[e] != TRK_FREE) && (state_d[e] == TRK_FREE);
      end
    end
  end

  // Enable entries with an event
  // Without one the next state equals the state, because an entry that finishes
  // with nothing pending is freed in the cycle it finishes.
  assign update = alloc_sel | link_sel | replay_sel | replay_next_sel | load_sel |
                  evt_bank_sf_sel | evt_bank_evict_sel | evt_bank_hand_sel | evt_bank_bi_sel |
                  evt_bank_wake_sel | evt_bank_sf_release_sel | evt_bank_data_sel |
                  evt_bank_rd_sel | evt_bank_wr_sel | evt_bank_derived_sel |
                  evt_bank_fwd_done_sel | ndr_grant | drs_grant | san_grant;

  // Update control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
        state_q[e] <= TRK_FREE;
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
      sf_done_q        <= '0;
      evict_q          <= '0;
      fresh_q          <= '0;
      dirty_wr_q       <= '0;
      poison_q         <= '0;
    end else begin
      for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
        if (update[e]) begin
          state_q[e]          <= state_d[e];
          next_q[e]           <= next_d[e];
          sf_done_q[e]        <= sf_done_d[e];
          evict_q[e]          <= evict_d[e];
          fresh_q[e]          <= fresh_d[e];
          dirty_wr_q[e]       <= dirty_wr_d[e];
          poison_q[e]         <= poison_d[e];
          tail_q[e]           <= tail_d[e];
          has_next_q[e]       <= has_next_d[e];
          fwd_pending_q[e]    <= fwd_pending_d[e];
          fwd_succ_q[e]       <= fwd_succ_d[e];
          next_forwarded_q[e] <= next_forwarded_d[e];
          ndr_pending_q[e]    <= ndr_pending_d[e];
          drs_pending_q[e]    <= drs_pending_d[e];
          san_pending_q[e]    <= san_pending_d[e];
          error_q[e]          <= error_d[e];
        end
      end
    end
  end

  // Write the fields that steer control at allocation. They are reset so that
  // no unknown value reaches a valid or a select, whatever gates synthesis picks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
        host_q[e]       <= '0;
        opcode_q[e]     <= OP_RD;
        meta_q[e]       <= META_NC;
        bg_kind_q[e]    <= BG_ZERO_WRITE;
        background_q[e] <= 1'b0;
        fwd_source_q[e] <= 1'b0;
      end
    end else begin
      for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
        if (alloc_sel[e]) begin
          host_q[e] <= pipe_trk_op_p2.host;
          opcode_q[e] <= pipe_trk_op_p2.opcode;
          meta_q[e] <= pipe_trk_op_p2.meta;
          bg_kind_q[e] <= pipe_trk_op_p2.bg_kind;
          background_q[e] <= pipe_trk_background_p2;
          fwd_source_q[e] <= (pipe_trk_op_p2.opcode == OP_WR) &&
                             (pipe_trk_op_p2.meta != META_WB) && !pipe_trk_background_p2 &&
                             !pipe_trk_shared_p2;
        end
        if (evt_bank_evict_sel[e]) begin
          opcode_q[e]     <= OP_WR;
          meta_q[e]       <= META_WB;
          host_q[e]       <= '0;
          bg_kind_q[e]    <= BG_ZERO_WRITE;
          background_q[e] <= 1'b0;
          fwd_source_q[e] <= 1'b0;
        end
      end
    end
  end

  // Write the line, which the hazard and release compares read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
        if (evt_bank_evict_sel[e]) begin
          line_q[e] <= pipe_trk_evict_line_p4;
        end else if (alloc_sel[e]) begin
          line_q[e] <= pipe_trk_op_p2.line[LINE_W-1:0];
        end
      end
    end
  end

  // Write the tag, which travels only as data
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
      if (evt_bank_evict_sel[e]) begin
        tag_q[e] <= '0;
      end else if (alloc_sel[e]) begin
        tag_q[e] <= pipe_trk_op_p2.tag;
      end
    end
  end

  // Remember where the dirty data under a partial write waits
  always_comb begin
    for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
      data_slot_write[e] = evt_bank_bi_sel[e] && bi_trk_done_dirty && !bi_trk_done_evict &&
                           (opcode_q[e] == OP_WRP);
      data_slot_next[e] = data_slot_write[e] ? bi_trk_done_slot : data_slot_q[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_slot_q <= '0;
    end else begin
      for (int unsigned e = 0; e < BANK_ENTRIES; e++) begin
        if (data_slot_write[e]) begin
          data_slot_q[e] <= bi_trk_done_slot;
        end
      end
    end
  end

  // Show the next state to the response pick and the replay flags
  assign ndr_pending_next        = ndr_pending_d;
  assign drs_pending_next        = drs_pending_d;
  assign sf_done_next            = sf_done_d;
  assign dirty_wr_next           = dirty_wr_d;
  assign poison_next             = poison_d;
  assign evict_next              = evict_d;
  assign fresh_next              = fresh_d;

  // Drive the entry state to the tracker
  assign bank_trk_state          = state_q;
  assign bank_trk_tail           = tail_q;
  assign bank_trk_has_next       = has_next_q;
  assign bank_trk_next           = next_q;
  assign bank_trk_fwd_pending    = fwd_pending_q;
  assign bank_trk_fwd_succ       = fwd_succ_q;
  assign bank_trk_next_forwarded = next_forwarded_q;
  assign bank_trk_ndr_pending    = ndr_pending_q;
  assign bank_trk_drs_pending    = drs_pending_q;
  assign bank_trk_san_pending    = san_pending_q;
  assign bank_trk_error          = error_q;
  assign bank_trk_sf_done        = sf_done_q;
  assign bank_trk_evict          = evict_q;
  assign bank_trk_fresh          = fresh_q;
  assign bank_trk_dirty_wr       = dirty_wr_q;
  assign bank_trk_poison         = poison_q;
  assign bank_trk_host           = host_q;
  assign bank_trk_tag            = tag_q;
  assign bank_trk_opcode         = opcode_q;
  assign bank_trk_meta           = meta_q;
  assign bank_trk_line           = line_q;
  assign bank_trk_bg_kind        = bg_kind_q;
  assign bank_trk_background     = background_q;
  assign bank_trk_fwd_source     = fwd_source_q;

  // Unused op fields
  logic unused_bank;
  assign unused_bank = ^{pipe_trk_op_p2.source, pipe_trk_op_p2.entry};

endmodule
