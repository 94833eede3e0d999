// Home pipeline stages P0 to P4

module lpc_home_pipe
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  parameter  int unsigned LINE_W          = 32,
  parameter  bit          FEATURE_DC      = 1'b1,
  parameter  bit          FEATURE_SF      = 1'b0,
  localparam int unsigned ReqEntries      = home_entries(TRACKER_ENTRIES, NUM_MEDIA),
  localparam int unsigned HomeEntries     = ReqEntries + (FEATURE_SF ? EvictEntries : 0),
  localparam int unsigned EntryW          = $clog2(HomeEntries),
  localparam int unsigned SlotW           = $clog2(BiSlots)
) (
  input logic clk,
  input logic rst_n,

  // Home number for records
  input logic [MediaW-1:0] top_home_index,

  // Op entering P0
  input  logic                       arb_pipe_valid_p0,
  input  home_op_t                   arb_pipe_op_p0,
  input  logic                       arb_pipe_background_p0,
  input  logic                       arb_pipe_new_p0,
  input  logic     [      DataW-1:0] arb_pipe_data_p0,
  input  logic     [      MaskW-1:0] arb_pipe_mask_p0,
  output logic                       pipe_arb_busy,
  output logic                       pipe_arb_hold,
  output logic     [ClaimCountW-1:0] pipe_arb_claims,

  // Firewall bank
  output logic [   LINE_W-1:0] pipe_fw_line_p0,
  input  logic [NUM_HOSTS-1:0] fw_pipe_mask_p1,
  input  logic                 fw_pipe_shared_p1,

  // Tracker interface
  output logic     [       LINE_W-1:0] pipe_trk_line_p0,
  input  logic                         trk_pipe_hit_p1,
  input  logic     [       EntryW-1:0] trk_pipe_hit_entry_p1,
  input  logic     [       EntryW-1:0] trk_pipe_free_entry_p1,
  output logic                         pipe_trk_alloc_valid_p2,
  output logic     [       EntryW-1:0] pipe_trk_alloc_entry_p2,
  output home_op_t                     pipe_trk_op_p2,
  output logic                         pipe_trk_background_p2,
  output logic                         pipe_trk_denied_p2,
  output logic                         pipe_trk_pred_valid_p2,
  output logic     [       EntryW-1:0] pipe_trk_pred_entry_p2,
  output logic                         pipe_trk_shared_p2,
  output logic                         pipe_trk_evict_p2,
  input  logic                         trk_pipe_start_p2,
  output logic                         pipe_trk_replay_valid_p1,
  output logic     [       EntryW-1:0] pipe_trk_replay_entry_p1,
  output logic                         pipe_trk_replay_valid_p2,
  output logic     [       EntryW-1:0] pipe_trk_replay_entry_p2,
  input  logic                         trk_pipe_replay_sf_done_p2,
  input  logic                         trk_pipe_replay_write_p2,
  input  logic                         trk_pipe_replay_poison_p2,
  input  logic                         trk_pipe_replay_evict_p2,
  input  logic                         trk_pipe_replay_fresh_p2,
  input  logic     [TrackerIndexW-1:0] trk_pipe_replay_wbuf_p2,

  // Snoop-filter outcome to the tracker
  output logic              pipe_trk_sf_valid_p4,
  output logic [EntryW-1:0] pipe_trk_sf_entry_p4,
  output logic              pipe_trk_sf_go_p4,
  output logic              pipe_trk_sf_bi_p4,
  output logic              pipe_trk_sf_park_p4,
  output logic              pipe_trk_sf_stale_p4,
  output logic              pipe_trk_sf_handover_p4,
  output logic [EntryW-1:0] pipe_trk_hand_entry_p4,
  output logic              pipe_trk_evict_alloc_p4,
  output logic [EntryW-1:0] pipe_trk_evict_entry_p4,
  output logic [LINE_W-1:0] pipe_trk_evict_line_p4,

  // Snoop filter
  output logic                    pipe_sf_read_p1,
  output logic       [LINE_W-1:0] pipe_sf_line_p1,
  input  logic                    sf_pipe_stall_p1,
  output logic                    pipe_sf_turn_p3,
  output sf_op_t                  pipe_sf_op_p3,
  input  sf_result_t              sf_pipe_result_p3,

  // BI engine
  output logic       [       EntryW-1:0] pipe_bi_entry_p3,
  output logic                           pipe_bi_turn_p3,
  input  logic                           bi_pipe_slot_ok_p3,
  input  logic                           bi_pipe_evict_ok_p3,
  input  logic       [        SlotW-1:0] bi_pipe_free_slot_p3,
  input  logic       [        SlotW-1:0] bi_pipe_evict_slot_p3,
  output logic       [        SlotW-1:0] pipe_bi_slot_p3,
  input  logic       [       LINE_W-1:0] bi_pipe_hand_line_p3,
  input  logic       [       EntryW-1:0] bi_pipe_hand_entry_p3,
  output logic                           pipe_bi_evict_valid_p3,
  output logic       [       LINE_W-1:0] pipe_bi_evict_line_p3,
  output logic       [       LINE_W-1:0] pipe_bi_evict_hand_line_p3,
  output logic       [       EntryW-1:0] pipe_bi_evict_hand_entry_p3,
  output logic                           pipe_bi_launch_valid_p3,
  output bi_launch_t                     pipe_bi_launch_p3,
  output logic                           pipe_bi_wait_valid_p3,
  output logic                           pipe_bi_wait_way_p3,
  output logic                           pipe_bi_rsp_valid_p2,
  output bi_id_t                         pipe_bi_rsp_id_p2,
  output logic       [        HostW-1:0] pipe_bi_rsp_host_p2,
  output logic       [       LINE_W-1:0] pipe_bi_rsp_line_p2,
  input  logic                           bi_pipe_rsp_data_p2,
  input  logic       [TrackerIndexW-1:0] bi_pipe_rsp_wbuf_p2,
  output logic                           pipe_bi_rsp_valid_p3,
  output bi_id_t                         pipe_bi_rsp_id_p3,
  output logic       [        HostW-1:0] pipe_bi_rsp_host_p3,
  output logic                           pipe_bi_rsp_dirty_p3,
  output logic                           pipe_bi_rsp_poison_p3,
  input  logic                           bi_pipe_rsp_expected_p3,
  input  logic                           bi_pipe_rsp_last_p3,
  input  sf_kind_e                       bi_pipe_rsp_owner_kind_p3,
  input  logic       [        HostW-1:0] bi_pipe_rsp_owner_host_p3,

  // Media side
  output logic                         pipe_disp_valid,
  output disp_op_t                     pipe_disp,
  output logic                         pipe_wbuf_valid,
  output logic     [TrackerIndexW-1:0] pipe_wbuf_entry,
  output logic     [        DataW-1:0] pipe_wbuf_data,
  output logic     [        MaskW-1:0] pipe_wbuf_mask,

  // Error records
  output logic     pipe_ras_err_valid,
  output err_rec_t pipe_ras_err
);

  // A BIRSP travels with its id, dirty and poison bits in the tag field
  localparam int unsigned BirspDirtyBit = BiIdW;
  localparam int unsigned BirspPoisonBit = BiIdW + 1;

  // Stage registers
  logic                    p1_valid_q;
  home_op_t                p1_op_q;
  logic                    p1_background_q;
  logic                    p1_new_q;
  logic     [   DataW-1:0] p1_data_q;
  logic     [   MaskW-1:0] p1_mask_q;
  logic                    p1_ahead1_q;
  logic                    p1_ahead2_q;

  logic                    p2_valid_q;
  home_op_t                p2_op_q;
  logic                    p2_background_q;
  logic                    p2_new_q;
  logic                    p2_denied_q;
  logic                    p2_shared_q;
  logic     [  EntryW-1:0] p2_entry_q;
  logic                    p2_pred_valid_q;
  logic     [  EntryW-1:0] p2_pred_entry_q;
  logic     [   DataW-1:0] p2_data_q;
  logic     [   MaskW-1:0] p2_mask_q;

  logic                    p3_valid_q;
  logic                    p3_new_q;
  logic                    p3_alloc_q;
  logic     [  EntryW-1:0] p3_entry_q;
  logic                    p3_turn_q;
  logic                    p3_birsp_q;
  logic                    p3_denied_q;
  logic                    p3_evict_q;
  home_op_t                p3_op_q;
  logic                    p3_background_q;
  logic                    p4_valid_q;
  logic                    p4_new_q;

  logic     [MaxHosts-1:0] p1_mask;
  logic                    p1_denied;
  logic                    p1_shared;
  logic                    p1_stall;
  logic                    p1_pred_valid;
  logic     [  EntryW-1:0] p1_pred_entry;
  logic     [  LINE_W-1:0] p0_line;
  logic                    p2_alloc;
  logic                    p2_evict_link;
  logic                    p2_write;
  logic                    p2_replay;
  logic                    p2_birsp;
  logic                    p2_issue;
  logic                    p2_issue_write;
  logic                    p2_turn;

  // Dispatch candidates and skid
  logic                    p2_disp_valid;
  disp_op_t                p2_disp;
  logic                    p3_disp_valid;
  disp_op_t                p3_disp;
  logic                    skid_valid_q;
  disp_op_t                skid_q;
  logic                    disp_valid_q;
  disp_op_t                disp_q;

  logic                    p3_bi_unexpected;
  logic                    p3_bi_poison;
  logic                    err_valid_q;
  err_rec_t                err_q;

  // Hold the op in P1 while the snoop filter stalls it, and let the
  // lookups of P0 refresh its firewall and hazard results meanwhile
  assign p1_stall = FEATURE_SF && p1_valid_q && sf_pipe_stall_p1;
  assign p0_line = p1_stall ? p1_op_q.line[LINE_W-1:0] : arb_pipe_op_p0.line[LINE_W-1:0];
  assign pipe_fw_line_p0 = p0_line;
  assign pipe_trk_line_p0 = p0_line;
  assign pipe_arb_hold = p1_stall;

  assign pipe_arb_busy = p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q;

  // Count unseen allocations
  assign pipe_arb_claims = ClaimCountW'(p1_valid_q && p1_new_q) +
                           ClaimCountW'(p2_valid_q && p2_new_q) + ClaimCountW'(p3_new_q) +
                           ClaimCountW'(p4_new_q);

  // P0 to P1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q  <= 1'b0;
      p1_ahead1_q <= 1'b0;
      p1_ahead2_q <= 1'b0;
    end else begin
      if (!p1_stall) begin
        p1_valid_q <= arb_pipe_valid_p0;
      end
      p1_ahead1_q <= !p1_stall && p1_valid_q &&
                     (p1_new_q || (FEATURE_SF && p1_op_q.source == SRC_OP_REPLAY)) &&
                     (p1_op_q.line[LINE_W-1:0] == p0_line);
      p1_ahead2_q <= p2_valid_q && (p2_new_q || p2_evict_link) && !p2_denied_q &&
                     (p2_op_q.line[LINE_W-1:0] == p0_line);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_op_q         <= '0;
      p1_background_q <= 1'b0;
      p1_new_q        <= 1'b0;
    end else if (arb_pipe_valid_p0 && !p1_stall) begin
      p1_op_q         <= arb_pipe_op_p0;
      p1_background_q <= arb_pipe_background_p0;
      p1_new_q        <= arb_pipe_new_p0;
    end
  end

  // Hold the write payload
  always_ff @(posedge clk) begin
    if (arb_pipe_valid_p0 && !p1_stall) begin
      p1_data_q <= arb_pipe_data_p0;
      p1_mask_q <= arb_pipe_mask_p0;
    end
  end

  // Decide access at P1
  // Background ops skip the host check.
  always_comb begin
    p1_mask                = '0;
    p1_mask[NUM_HOSTS-1:0] = fw_pipe_mask_p1;
    p1_denied              = 1'b0;
    if (p1_new_q && !p1_background_q) begin
      p1_denied = (p1_op_q.opcode == OP_RSV) || (FEATURE_DC && !p1_mask[p1_op_q.host]);
    end
  end

  // Read the snoop-filter set
  // Only an op on a shared extent reads it, and a scrub read never does.
  assign p1_shared = FEATURE_SF && fw_pipe_shared_p1 && !p1_denied &&
                     !(p1_background_q && p1_op_q.bg_kind == BG_SCRUB_READ);
  assign pipe_sf_read_p1 = p1_valid_q && p1_shared;
  assign pipe_sf_line_p1 = p1_op_q.line[LINE_W-1:0];

  // Let the tracker read the replay flags of a replayed op in P1
  assign pipe_trk_replay_valid_p1 = p1_valid_q && (p1_op_q.source == SRC_OP_REPLAY);
  assign pipe_trk_replay_entry_p1 = p1_op_q.entry[EntryW-1:0];

  // Choose the predecessor
  always_comb begin
    p1_pred_valid = 1'b0;
    p1_pred_entry = trk_pipe_hit_entry_p1;
    if (p1_ahead1_q && p2_valid_q && (p2_new_q || p2_evict_link) && !p2_denied_q) begin
      p1_pred_valid = 1'b1;
      p1_pred_entry = pipe_trk_alloc_entry_p2;
    end else if (p1_ahead2_q && p3_alloc_q) begin
      p1_pred_valid = 1'b1;
      p1_pred_entry = p3_entry_q;
    end else if (trk_pipe_hit_p1) begin
      p1_pred_valid = 1'b1;
    end
  end

  // P1 to P2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q && !p1_stall;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_op_q         <= '0;
      p2_background_q <= 1'b0;
      p2_new_q        <= 1'b0;
      p2_denied_q     <= 1'b0;
      p2_shared_q     <= 1'b0;
      p2_entry_q      <= '0;
      p2_pred_valid_q <= 1'b0;
      p2_pred_entry_q <= '0;
    end else if (p1_valid_q && !p1_stall) begin
      p2_op_q         <= p1_op_q;
      p2_background_q <= p1_background_q;
      p2_new_q        <= p1_new_q;
      p2_denied_q     <= p1_denied;
      p2_shared_q     <= p1_shared;
      p2_entry_q      <= trk_pipe_free_entry_p1;
      p2_pred_valid_q <= p1_pred_valid;
      p2_pred_entry_q <= p1_pred_entry;
    end
  end

  // Hold the write payload
  always_ff @(posedge clk) begin
    if (p1_valid_q && !p1_stall) begin
      p2_data_q <= p1_background_q ? '0 : p1_data_q;
      p2_mask_q <= p1_mask_q;
    end
  end

  // Allocate, link or issue
  // A new eviction links here like a new op.
  assign p2_birsp                 = p2_valid_q && (p2_op_q.source == SRC_OP_BIRSP);
  assign p2_replay                = p2_valid_q && (p2_op_q.source == SRC_OP_REPLAY);
  assign p2_evict_link            = FEATURE_SF && p2_replay && trk_pipe_replay_fresh_p2;
  assign p2_alloc                 = (p2_valid_q && p2_new_q) || p2_evict_link;
  assign p2_write                 = (p2_op_q.opcode != OP_RD);

  assign pipe_trk_alloc_valid_p2  = p2_alloc;
  assign pipe_trk_alloc_entry_p2  = p2_evict_link ? p2_op_q.entry[EntryW-1:0] : p2_entry_q;
  assign pipe_trk_op_p2           = p2_op_q;
  assign pipe_trk_background_p2   = p2_background_q;
  assign pipe_trk_denied_p2       = p2_denied_q && !p2_evict_link;
  assign pipe_trk_pred_valid_p2   = p2_pred_valid_q;
  assign pipe_trk_pred_entry_p2   = p2_pred_entry_q;
  assign pipe_trk_shared_p2       = p2_shared_q;
  assign pipe_trk_evict_p2        = p2_evict_link;
  assign pipe_trk_replay_valid_p2 = p2_replay && !p2_evict_link;
  assign pipe_trk_replay_entry_p2 = p2_op_q.entry[EntryW-1:0];

  // Issue or wait for the turn
  // Private ops and finished shared ops issue at P2, and the others take their
  // turn at P3.
  always_comb begin
    p2_issue       = 1'b0;
    p2_issue_write = p2_write;
    p2_turn        = 1'b0;
    if (p2_alloc && trk_pipe_start_p2) begin
      if (p2_shared_q || p2_evict_link) begin
        p2_turn = 1'b1;
      end else begin
        p2_issue = 1'b1;
      end
    end else if (p2_replay && !p2_evict_link) begin
      if ((p2_shared_q || trk_pipe_replay_evict_p2) && !trk_pipe_replay_sf_done_p2) begin
        p2_turn = 1'b1;
      end else begin
        p2_issue       = 1'b1;
        p2_issue_write = p2_write || trk_pipe_replay_write_p2;
      end
    end
  end

  // Write the write-buffer slot
  // A new write fills its own slot and a dirty BIRSP fills its owner's.
  assign pipe_bi_rsp_valid_p2 = p2_birsp;
  assign pipe_bi_rsp_id_p2 = bi_id_t'(p2_op_q.tag[BiIdW-1:0]);
  assign pipe_bi_rsp_host_p2 = p2_op_q.host;
  assign pipe_bi_rsp_line_p2 = p2_op_q.line[LINE_W-1:0];
  assign pipe_wbuf_valid      = (p2_valid_q && p2_new_q && !p2_denied_q && p2_write) ||
                                (FEATURE_SF && p2_birsp && p2_op_q.tag[BirspDirtyBit] &&
                                 bi_pipe_rsp_data_p2);
  assign pipe_wbuf_entry = p2_birsp ? bi_pipe_rsp_wbuf_p2 : TrackerIndexW'(p2_entry_q);
  assign pipe_wbuf_data = p2_data_q;
  assign pipe_wbuf_mask = p2_birsp ? '1 : p2_mask_q;

  // Form the P2 media op
  always_comb begin
    p2_disp_valid = p2_issue;
    p2_disp.entry = TrackerIndexW'(pipe_trk_alloc_entry_p2);
    if (p2_replay) begin
      p2_disp.entry = trk_pipe_replay_wbuf_p2;
    end
    p2_disp.host       = p2_op_q.host;
    p2_disp.tag        = p2_op_q.tag;
    p2_disp.write      = p2_issue_write;
    p2_disp.background = p2_background_q || (p2_replay && trk_pipe_replay_evict_p2);
    p2_disp.poison     = p2_replay && trk_pipe_replay_poison_p2;
    p2_disp.line       = p2_op_q.line;
  end

  // P2 to P3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q  <= 1'b0;
      p3_new_q    <= 1'b0;
      p3_alloc_q  <= 1'b0;
      p3_turn_q   <= 1'b0;
      p3_birsp_q  <= 1'b0;
      p3_denied_q <= 1'b0;
      p4_valid_q  <= 1'b0;
      p4_new_q    <= 1'b0;
    end else begin
      p3_valid_q  <= p2_valid_q;
      p3_new_q    <= p2_valid_q && p2_new_q;
      p3_alloc_q  <= p2_alloc && !pipe_trk_denied_p2;
      p3_turn_q   <= FEATURE_SF && p2_turn;
      p3_birsp_q  <= p2_birsp;
      p3_denied_q <= p2_valid_q && p2_new_q && p2_denied_q;
      p4_valid_q  <= p3_valid_q;
      p4_new_q    <= p3_new_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_entry_q      <= '0;
      p3_op_q         <= '0;
      p3_background_q <= 1'b0;
      p3_evict_q      <= 1'b0;
    end else if (p2_valid_q) begin
      p3_entry_q      <= p2_replay ? p2_op_q.entry[EntryW-1:0] : pipe_trk_alloc_entry_p2;
      p3_op_q         <= p2_op_q;
      p3_background_q <= p2_background_q;
      p3_evict_q      <= p2_evict_link || (p2_replay && trk_pipe_replay_evict_p2);
    end
  end

  // Snoop-filter turn at P3
  always_comb begin
    sf_kind_e kind;
    kind = SF_RD_NC;
    if (p3_birsp_q) begin
      kind = SF_BIRSP;
    end else if (p3_evict_q) begin
      kind = SF_EVICT;
    end else if (p3_background_q) begin
      kind = SF_ZERO;
    end else if (p3_op_q.opcode == OP_RD) begin
      kind = (p3_op_q.meta == META_E) ? SF_RD_E : (p3_op_q.meta == META_S) ? SF_RD_S : SF_RD_NC;
    end else if (p3_op_q.opcode != OP_RD && p3_op_q.meta == META_WB) begin
      kind = SF_WB;
    end else begin
      kind = SF_WR;
    end

    pipe_sf_op_p3.kind       = kind;
    pipe_sf_op_p3.host       = p3_op_q.host;
    pipe_sf_op_p3.owner_kind = bi_pipe_rsp_owner_kind_p3;
    pipe_sf_op_p3.owner_host = bi_pipe_rsp_owner_host_p3;
    pipe_sf_op_p3.last       = bi_pipe_rsp_last_p3;
    pipe_sf_op_p3.evict_ok   = bi_pipe_evict_ok_p3;
    pipe_sf_op_p3.bi_ok      = bi_pipe_slot_ok_p3;
    pipe_sf_op_p3.hand_line  = LocalLineW'(bi_pipe_hand_line_p3);
  end

  assign pipe_sf_turn_p3 = p3_turn_q || (p3_birsp_q && bi_pipe_rsp_expected_p3);
  assign pipe_bi_entry_p3 = p3_entry_q;
  assign pipe_bi_turn_p3 = p3_turn_q;

  // Map eviction entries to slots
  // An eviction entry owns the BI slot of the same number in the reserve.
  assign pipe_bi_slot_p3 = p3_birsp_q ? SlotW'(p3_op_q.tag[BiSlotW-1:0]) :
                           SlotW'(BiReqSlots) + SlotW'(p3_entry_q - EntryW'(ReqEntries));

  // Act on the turn result
  always_comb begin
    logic stale;
    stale = (pipe_sf_op_p3.kind == SF_WB) && !sf_pipe_result_p3.owner;

    pipe_bi_launch_valid_p3 = p3_turn_q && sf_pipe_result_p3.bi;
    pipe_bi_launch_p3.slot = p3_evict_q ? pipe_bi_slot_p3 : bi_pipe_free_slot_p3;
    pipe_bi_launch_p3.line = LocalLineW'(p3_op_q.line);
    pipe_bi_launch_p3.targets = sf_pipe_result_p3.targets;
    pipe_bi_launch_p3.owner = TrackerIndexW'(p3_entry_q);
    pipe_bi_launch_p3.owner_kind = pipe_sf_op_p3.kind;
    pipe_bi_launch_p3.owner_host = p3_op_q.host;
    pipe_bi_launch_p3.merge = (p3_op_q.opcode == OP_WRP) && !p3_birsp_q;

    pipe_bi_evict_valid_p3 = p3_turn_q && sf_pipe_result_p3.evict;
    pipe_bi_evict_line_p3 = LINE_W'(sf_pipe_result_p3.victim_line);
    pipe_bi_evict_hand_line_p3 = p3_op_q.line[LINE_W-1:0];
    pipe_bi_evict_hand_entry_p3 = p3_entry_q;
    pipe_bi_wait_valid_p3 = p3_turn_q && (sf_pipe_result_p3.slot_wait ||
                                          (sf_pipe_result_p3.park && !sf_pipe_result_p3.evict));
    pipe_bi_wait_way_p3 = sf_pipe_result_p3.park;

    pipe_bi_rsp_valid_p3 = p3_birsp_q;
    pipe_bi_rsp_id_p3 = bi_id_t'(p3_op_q.tag[BiIdW-1:0]);
    pipe_bi_rsp_host_p3 = p3_op_q.host;
    pipe_bi_rsp_dirty_p3 = p3_op_q.tag[BirspDirtyBit];
    pipe_bi_rsp_poison_p3 = p3_op_q.tag[BirspPoisonBit];

    p3_disp_valid = p3_turn_q && !sf_pipe_result_p3.bi && !sf_pipe_result_p3.park &&
                    !sf_pipe_result_p3.slot_wait && !stale && !p3_evict_q;
    p3_disp.entry = TrackerIndexW'(p3_entry_q);
    p3_disp.host = p3_op_q.host;
    p3_disp.tag = p3_op_q.tag;
    p3_disp.write = (p3_op_q.opcode != OP_RD);
    p3_disp.background = p3_background_q;
    p3_disp.poison = 1'b0;
    p3_disp.line = p3_op_q.line;
  end

  // P3 to P4
  // The tracker takes the outcome one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_trk_sf_valid_p4    <= 1'b0;
      pipe_trk_evict_alloc_p4 <= 1'b0;
    end else begin
      pipe_trk_sf_valid_p4    <= p3_turn_q;
      pipe_trk_evict_alloc_p4 <= pipe_bi_evict_valid_p3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_trk_sf_entry_p4    <= '0;
      pipe_trk_sf_go_p4       <= 1'b0;
      pipe_trk_sf_bi_p4       <= 1'b0;
      pipe_trk_sf_park_p4     <= 1'b0;
      pipe_trk_sf_stale_p4    <= 1'b0;
      pipe_trk_sf_handover_p4 <= 1'b0;
      pipe_trk_hand_entry_p4  <= '0;
      pipe_trk_evict_entry_p4 <= '0;
      pipe_trk_evict_line_p4  <= '0;
    end else if (p3_turn_q) begin
      pipe_trk_sf_entry_p4 <= p3_entry_q;
      pipe_trk_sf_go_p4 <= p3_disp_valid;
      pipe_trk_sf_bi_p4 <= sf_pipe_result_p3.bi;
      pipe_trk_sf_park_p4 <= sf_pipe_result_p3.park || sf_pipe_result_p3.slot_wait;
      pipe_trk_sf_stale_p4 <= (pipe_sf_op_p3.kind == SF_WB) && !sf_pipe_result_p3.owner;
      pipe_trk_sf_handover_p4 <= sf_pipe_result_p3.handover;
      pipe_trk_hand_entry_p4 <= bi_pipe_hand_entry_p3;
      pipe_trk_evict_entry_p4 <= EntryW'(ReqEntries) +
                                 EntryW'(bi_pipe_evict_slot_p3 - SlotW'(BiReqSlots));
      pipe_trk_evict_line_p4 <= LINE_W'(sf_pipe_result_p3.victim_line);
    end
  end

  // Queue the media op
  // A P3 op and a P2 op can meet, and the later one waits one cycle in the skid register.
  // Each op issues once, so one skid entry is enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      disp_valid_q <= skid_valid_q || p3_disp_valid || p2_disp_valid;
      skid_valid_q <= (skid_valid_q && (p3_disp_valid || p2_disp_valid)) ||
                      (p3_disp_valid && p2_disp_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_q <= '0;
      skid_q <= '0;
    end else begin
      if (skid_valid_q) begin
        disp_q <= skid_q;
      end else if (p3_disp_valid) begin
        disp_q <= p3_disp;
      end else if (p2_disp_valid) begin
        disp_q <= p2_disp;
      end
      if (skid_valid_q && p3_disp_valid) begin
        skid_q <= p3_disp;
      end else if ((skid_valid_q || p3_disp_valid) && p2_disp_valid) begin
        skid_q <= p2_disp;
      end
    end
  end

  assign pipe_disp_valid = disp_valid_q;
  assign pipe_disp = disp_q;

  // Log errors at P3
  // A denial, a BIRSP that no BI waits for, or a taken dirty BIRSP with poison
  // makes a record.
  assign p3_bi_unexpected = p3_birsp_q && (!FEATURE_SF || !bi_pipe_rsp_expected_p3);
  assign p3_bi_poison     = FEATURE_SF && p3_birsp_q && bi_pipe_rsp_expected_p3 &&
                            p3_op_q.tag[BirspDirtyBit] && p3_op_q.tag[BirspPoisonBit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= p3_denied_q || p3_bi_unexpected || p3_bi_poison;
    end
  end

  // Hold the error record
  // A stray BIRSP has no line of its own, so its record carries address 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q.source <= SRC_HOME;
      err_q.kind   <= ERR_DENIED;
      err_q.host   <= '0;
      err_q.tag    <= '0;
      err_q.port   <= '0;
      err_q.addr   <= '0;
    end else if (p3_valid_q) begin
      err_q.source <= SRC_HOME;
      err_q.kind   <= !p3_birsp_q ? ERR_DENIED : p3_bi_poison ? ERR_BI_POISON : ERR_BI_UNEXPECTED;
      err_q.host   <= p3_op_q.host;
      err_q.tag    <= p3_birsp_q ? TagW'(p3_op_q.tag[BiIdW-1:0]) : p3_op_q.tag;
      err_q.port   <= top_home_index;
      err_q.addr   <= p3_bi_unexpected ? '0 : HpaW'({p3_op_q.line, LineOffsetW'(0)});
    end
  end

  assign pipe_ras_err_valid = err_valid_q;
  assign pipe_ras_err       = err_q;

  // Unused P3 fields
  logic unused_pipe;
  assign unused_pipe = ^{p3_op_q.source, p3_op_q.entry, p3_op_q.bg_kind, sf_pipe_result_p3.tracked};

endmodule
