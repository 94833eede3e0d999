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
  logic                    valid_p1_q;
  home_op_t                op_p1_q;
  logic                    background_p1_q;
  logic                    new_p1_q;
  logic     [   DataW-1:0] data_p1_q;
  logic     [   MaskW-1:0] mask_p1_q;
  logic                    ahead1_p1_q;
  logic                    ahead2_p1_q;

  logic                    valid_p2_q;
  home_op_t                op_p2_q;
  logic                    background_p2_q;
  logic                    new_p2_q;
  logic                    denied_p2_q;
  logic                    shared_p2_q;
  logic     [  EntryW-1:0] entry_p2_q;
  logic                    pred_valid_p2_q;
  logic     [  EntryW-1:0] pred_entry_p2_q;
  logic     [   DataW-1:0] data_p2_q;
  logic     [   MaskW-1:0] mask_p2_q;

  logic                    valid_p3_q;
  logic                    new_p3_q;
  logic                    alloc_p3_q;
  logic     [  EntryW-1:0] entry_p3_q;
  logic                    turn_p3_q;
  logic                    birsp_p3_q;
  logic                    denied_p3_q;
  logic                    evict_p3_q;
  home_op_t                op_p3_q;
  logic                    background_p3_q;
  logic                    valid_p4_q;
  logic                    new_p4_q;

  logic     [MaxHosts-1:0] mask_p1;
  logic                    denied_p1;
  logic                    shared_p1;
  logic                    stall_p1;
  logic                    pred_valid_p1;
  logic     [  EntryW-1:0] pred_entry_p1;
  logic     [  LINE_W-1:0] line_p0;
  logic                    alloc_p2;
  logic                    evict_link_p2;
  logic                    write_p2;
  logic                    replay_p2;
  logic                    birsp_p2;
  logic                    issue_p2;
  logic                    issue_write_p2;
  logic                    turn_p2;

  // Dispatch candidates and skid
  logic                    disp_valid_p2;
  disp_op_t                disp_p2;
  logic                    disp_valid_p3;
  disp_op_t                disp_p3;
  logic                    skid_valid_q;
  disp_op_t                skid_q;
  logic                    disp_valid_q;
  disp_op_t                disp_q;

  logic                    bi_unexpected_p3;
  logic                    bi_poison_p3;
  logic                    err_valid_q;
  err_rec_t                err_q;

  // Hold the op in P1 while the snoop filter stalls it, and let the
  // lookups of P0 refresh its firewall and hazard results meanwhile
  assign stall_p1 = FEATURE_SF && valid_p1_q && sf_pipe_stall_p1;
  assign line_p0 = stall_p1 ? op_p1_q.line[LINE_W-1:0] : arb_pipe_op_p0.line[LINE_W-1:0];
  assign pipe_fw_line_p0 = line_p0;
  assign pipe_trk_line_p0 = line_p0;
  assign pipe_arb_hold = stall_p1;

  assign pipe_arb_busy = valid_p1_q || valid_p2_q || valid_p3_q || valid_p4_q;

  // Count unseen allocations
  assign pipe_arb_claims = ClaimCountW'(valid_p1_q && new_p1_q) +
                           ClaimCountW'(valid_p2_q && new_p2_q) + ClaimCountW'(new_p3_q) +
                           ClaimCountW'(new_p4_q);

  // P0 to P1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1_q  <= 1'b0;
      ahead1_p1_q <= 1'b0;
      ahead2_p1_q <= 1'b0;
    end else begin
      if (!stall_p1) begin
        valid_p1_q <= arb_pipe_valid_p0;
      end
      ahead1_p1_q <= !stall_p1 && valid_p1_q &&
                     (new_p1_q || (FEATURE_SF && op_p1_q.source == SRC_OP_REPLAY)) &&
                     (op_p1_q.line[LINE_W-1:0] == line_p0);
      ahead2_p1_q <= valid_p2_q && (new_p2_q || evict_link_p2) && !denied_p2_q &&
                     (op_p2_q.line[LINE_W-1:0] == line_p0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_p1_q         <= '0;
      background_p1_q <= 1'b0;
      new_p1_q        <= 1'b0;
    end else if (arb_pipe_valid_p0 && !stall_p1) begin
      op_p1_q         <= arb_pipe_op_p0;
      background_p1_q <= arb_pipe_background_p0;
      new_p1_q        <= arb_pipe_new_p0;
    end
  end

  // Hold the write payload
  always_ff @(posedge clk) begin
    if (arb_pipe_valid_p0 && !stall_p1) begin
      data_p1_q <= arb_pipe_data_p0;
      mask_p1_q <= arb_pipe_mask_p0;
    end
  end

  // Decide access at P1
  // Background ops skip the host check.
  always_comb begin
    mask_p1                = '0;
    mask_p1[NUM_HOSTS-1:0] = fw_pipe_mask_p1;
    denied_p1              = 1'b0;
    if (new_p1_q && !background_p1_q) begin
      denied_p1 = (op_p1_q.opcode == OP_RSV) || (FEATURE_DC && !mask_p1[op_p1_q.host]);
    end
  end

  // Read the snoop-filter set
  // Only an op on a shared extent reads it, and a scrub read never does.
  assign shared_p1 = FEATURE_SF && fw_pipe_shared_p1 && !denied_p1 &&
                     !(background_p1_q && op_p1_q.bg_kind == BG_SCRUB_READ);
  assign pipe_sf_read_p1 = valid_p1_q && shared_p1;
  assign pipe_sf_line_p1 = op_p1_q.line[LINE_W-1:0];

  // Let the tracker read the replay flags of a replayed op in P1
  assign pipe_trk_replay_valid_p1 = valid_p1_q && (op_p1_q.source == SRC_OP_REPLAY);
  assign pipe_trk_replay_entry_p1 = op_p1_q.entry[EntryW-1:0];

  // Choose the predecessor
  always_comb begin
    pred_valid_p1 = 1'b0;
    pred_entry_p1 = trk_pipe_hit_entry_p1;
    if (ahead1_p1_q && valid_p2_q && (new_p2_q || evict_link_p2) && !denied_p2_q) begin
      pred_valid_p1 = 1'b1;
      pred_entry_p1 = pipe_trk_alloc_entry_p2;
    end else if (ahead2_p1_q && alloc_p3_q) begin
      pred_valid_p1 = 1'b1;
      pred_entry_p1 = entry_p3_q;
    end else if (trk_pipe_hit_p1) begin
      pred_valid_p1 = 1'b1;
    end
  end

  // P1 to P2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2_q <= 1'b0;
    end else begin
      valid_p2_q <= valid_p1_q && !stall_p1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_p2_q         <= '0;
      background_p2_q <= 1'b0;
      new_p2_q        <= 1'b0;
      denied_p2_q     <= 1'b0;
      shared_p2_q     <= 1'b0;
      entry_p2_q      <= '0;
      pred_valid_p2_q <= 1'b0;
      pred_entry_p2_q <= '0;
    end else if (valid_p1_q && !stall_p1) begin
      op_p2_q         <= op_p1_q;
      background_p2_q <= background_p1_q;
      new_p2_q        <= new_p1_q;
      denied_p2_q     <= denied_p1;
      shared_p2_q     <= shared_p1;
      entry_p2_q      <= trk_pipe_free_entry_p1;
      pred_valid_p2_q <= pred_valid_p1;
      pred_entry_p2_q <= pred_entry_p1;
    end
  end

  // Hold the write payload
  always_ff @(posedge clk) begin
    if (valid_p1_q && !stall_p1) begin
      data_p2_q <= background_p1_q ? '0 : data_p1_q;
      mask_p2_q <= mask_p1_q;
    end
  end

  // Allocate, link or issue
  // A new eviction links here like a new op.
  assign birsp_p2                 = valid_p2_q && (op_p2_q.source == SRC_OP_BIRSP);
  assign replay_p2                = valid_p2_q && (op_p2_q.source == SRC_OP_REPLAY);
  assign evict_link_p2            = FEATURE_SF && replay_p2 && trk_pipe_replay_fresh_p2;
  assign alloc_p2                 = (valid_p2_q && new_p2_q) || evict_link_p2;
  assign write_p2                 = (op_p2_q.opcode != OP_RD);

  assign pipe_trk_alloc_valid_p2  = alloc_p2;
  assign pipe_trk_alloc_entry_p2  = evict_link_p2 ? op_p2_q.entry[EntryW-1:0] : entry_p2_q;
  assign pipe_trk_op_p2           = op_p2_q;
  assign pipe_trk_background_p2   = background_p2_q;
  assign pipe_trk_denied_p2       = denied_p2_q && !evict_link_p2;
  assign pipe_trk_pred_valid_p2   = pred_valid_p2_q;
  assign pipe_trk_pred_entry_p2   = pred_entry_p2_q;
  assign pipe_trk_shared_p2       = shared_p2_q;
  assign pipe_trk_evict_p2        = evict_link_p2;
  assign pipe_trk_replay_valid_p2 = replay_p2 && !evict_link_p2;
  assign pipe_trk_replay_entry_p2 = op_p2_q.entry[EntryW-1:0];

  // Issue or wait for the turn
  // Private ops and finished shared ops issue at P2, and the others take their
  // turn at P3.
  always_comb begin
    issue_p2       = 1'b0;
    issue_write_p2 = write_p2;
    turn_p2        = 1'b0;
    if (alloc_p2 && trk_pipe_start_p2) begin
      if (shared_p2_q || evict_link_p2) begin
        turn_p2 = 1'b1;
      end else begin
        issue_p2 = 1'b1;
      end
    end else if (replay_p2 && !evict_link_p2) begin
      if ((shared_p2_q || trk_pipe_replay_evict_p2) && !trk_pipe_replay_sf_done_p2) begin
        turn_p2 = 1'b1;
      end else begin
        issue_p2       = 1'b1;
        issue_write_p2 = write_p2 || trk_pipe_replay_write_p2;
      end
    end
  end

  // Write the write-buffer slot
  // A new write fills its own slot and a dirty BIRSP fills its owner's.
  assign pipe_bi_rsp_valid_p2 = birsp_p2;
  assign pipe_bi_rsp_id_p2 = bi_id_t'(op_p2_q.tag[BiIdW-1:0]);
  assign pipe_bi_rsp_host_p2 = op_p2_q.host;
  assign pipe_bi_rsp_line_p2 = op_p2_q.line[LINE_W-1:0];
  assign pipe_wbuf_valid      = (valid_p2_q && new_p2_q && !denied_p2_q && write_p2) ||
                                (FEATURE_SF && birsp_p2 && op_p2_q.tag[BirspDirtyBit] &&
                                 bi_pipe_rsp_data_p2);
  assign pipe_wbuf_entry = birsp_p2 ? bi_pipe_rsp_wbuf_p2 : TrackerIndexW'(entry_p2_q);
  assign pipe_wbuf_data = data_p2_q;
  assign pipe_wbuf_mask = birsp_p2 ? '1 : mask_p2_q;

  // Form the P2 media op
  always_comb begin
    disp_valid_p2 = issue_p2;
    disp_p2.entry = TrackerIndexW'(pipe_trk_alloc_entry_p2);
    if (replay_p2) begin
      disp_p2.entry = trk_pipe_replay_wbuf_p2;
    end
    disp_p2.host       = op_p2_q.host;
    disp_p2.tag        = op_p2_q.tag;
    disp_p2.write      = issue_write_p2;
    disp_p2.background = background_p2_q || (replay_p2 && trk_pipe_replay_evict_p2);
    disp_p2.poison     = replay_p2 && trk_pipe_replay_poison_p2;
    disp_p2.line       = op_p2_q.line;
  end

  // P2 to P3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3_q  <= 1'b0;
      new_p3_q    <= 1'b0;
      alloc_p3_q  <= 1'b0;
      turn_p3_q   <= 1'b0;
      birsp_p3_q  <= 1'b0;
      denied_p3_q <= 1'b0;
      valid_p4_q  <= 1'b0;
      new_p4_q    <= 1'b0;
    end else begin
      valid_p3_q  <= valid_p2_q;
      new_p3_q    <= valid_p2_q && new_p2_q;
      alloc_p3_q  <= alloc_p2 && !pipe_trk_denied_p2;
      turn_p3_q   <= FEATURE_SF && turn_p2;
      birsp_p3_q  <= birsp_p2;
      denied_p3_q <= valid_p2_q && new_p2_q && denied_p2_q;
      valid_p4_q  <= valid_p3_q;
      new_p4_q    <= new_p3_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_p3_q      <= '0;
      op_p3_q         <= '0;
      background_p3_q <= 1'b0;
      evict_p3_q      <= 1'b0;
    end else if (valid_p2_q) begin
      entry_p3_q      <= replay_p2 ? op_p2_q.entry[EntryW-1:0] : pipe_trk_alloc_entry_p2;
      op_p3_q         <= op_p2_q;
      background_p3_q <= background_p2_q;
      evict_p3_q      <= evict_link_p2 || (replay_p2 && trk_pipe_replay_evict_p2);
    end
  end

  // Snoop-filter turn at P3
  always_comb begin
    sf_kind_e kind;
    kind = SF_RD_NC;
    if (birsp_p3_q) begin
      kind = SF_BIRSP;
    end else if (evict_p3_q) begin
      kind = SF_EVICT;
    end else if (background_p3_q) begin
      kind = SF_ZERO;
    end else if (op_p3_q.opcode == OP_RD) begin
      kind = (op_p3_q.meta == META_E) ? SF_RD_E : (op_p3_q.meta == META_S) ? SF_RD_S : SF_RD_NC;
    end else if (op_p3_q.opcode != OP_RD && op_p3_q.meta == META_WB) begin
      kind = SF_WB;
    end else begin
      kind = SF_WR;
    end

    pipe_sf_op_p3.kind       = kind;
    pipe_sf_op_p3.host       = op_p3_q.host;
    pipe_sf_op_p3.owner_kind = bi_pipe_rsp_owner_kind_p3;
    pipe_sf_op_p3.owner_host = bi_pipe_rsp_owner_host_p3;
    pipe_sf_op_p3.last       = bi_pipe_rsp_last_p3;
    pipe_sf_op_p3.evict_ok   = bi_pipe_evict_ok_p3;
    pipe_sf_op_p3.bi_ok      = bi_pipe_slot_ok_p3;
    pipe_sf_op_p3.hand_line  = LocalLineW'(bi_pipe_hand_line_p3);
  end

  assign pipe_sf_turn_p3 = turn_p3_q || (birsp_p3_q && bi_pipe_rsp_expected_p3);
  assign pipe_bi_entry_p3 = entry_p3_q;
  assign pipe_bi_turn_p3 = turn_p3_q;

  // Map eviction entries to slots
  // An eviction entry owns the BI slot of the same number in the reserve.
  assign pipe_bi_slot_p3 = birsp_p3_q ? SlotW'(op_p3_q.tag[BiSlotW-1:0]) :
                           SlotW'(BiReqSlots) + SlotW'(entry_p3_q - EntryW'(ReqEntries));

  // Act on the turn result
  always_comb begin
    logic stale;
    stale = (pipe_sf_op_p3.kind == SF_WB) && !sf_pipe_result_p3.owner;

    pipe_bi_launch_valid_p3 = turn_p3_q && sf_pipe_result_p3.bi;
    pipe_bi_launch_p3.slot = evict_p3_q ? pipe_bi_slot_p3 : bi_pipe_free_slot_p3;
    pipe_bi_launch_p3.line = LocalLineW'(op_p3_q.line);
    pipe_bi_launch_p3.targets = sf_pipe_result_p3.targets;
    pipe_bi_launch_p3.owner = TrackerIndexW'(entry_p3_q);
    pipe_bi_launch_p3.owner_kind = pipe_sf_op_p3.kind;
    pipe_bi_launch_p3.owner_host = op_p3_q.host;
    pipe_bi_launch_p3.merge = (op_p3_q.opcode == OP_WRP) && !birsp_p3_q;

    pipe_bi_evict_valid_p3 = turn_p3_q && sf_pipe_result_p3.evict;
    pipe_bi_evict_line_p3 = LINE_W'(sf_pipe_result_p3.victim_line);
    pipe_bi_evict_hand_line_p3 = op_p3_q.line[LINE_W-1:0];
    pipe_bi_evict_hand_entry_p3 = entry_p3_q;
    pipe_bi_wait_valid_p3 = turn_p3_q && (sf_pipe_result_p3.slot_wait ||
                                          (sf_pipe_result_p3.park && !sf_pipe_result_p3.evict));
    pipe_bi_wait_way_p3 = sf_pipe_result_p3.park;

    pipe_bi_rsp_valid_p3 = birsp_p3_q;
    pipe_bi_rsp_id_p3 = bi_id_t'(op_p3_q.tag[BiIdW-1:0]);
    pipe_bi_rsp_host_p3 = op_p3_q.host;
    pipe_bi_rsp_dirty_p3 = op_p3_q.tag[BirspDirtyBit];
    pipe_bi_rsp_poison_p3 = op_p3_q.tag[BirspPoisonBit];

    disp_valid_p3 = turn_p3_q && !sf_pipe_result_p3.bi && !sf_pipe_result_p3.park &&
                    !sf_pipe_result_p3.slot_wait && !stale && !evict_p3_q;
    disp_p3.entry = TrackerIndexW'(entry_p3_q);
    disp_p3.host = op_p3_q.host;
    disp_p3.tag = op_p3_q.tag;
    disp_p3.write = (op_p3_q.opcode != OP_RD);
    disp_p3.background = background_p3_q;
    disp_p3.poison = 1'b0;
    disp_p3.line = op_p3_q.line;
  end

  // P3 to P4
  // The tracker takes the outcome one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_trk_sf_valid_p4    <= 1'b0;
      pipe_trk_evict_alloc_p4 <= 1'b0;
    end else begin
      pipe_trk_sf_valid_p4    <= turn_p3_q;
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
    end else if (turn_p3_q) begin
      pipe_trk_sf_entry_p4 <= entry_p3_q;
      pipe_trk_sf_go_p4 <= disp_valid_p3;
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
      disp_valid_q <= skid_valid_q || disp_valid_p3 || disp_valid_p2;
      skid_valid_q <= (skid_valid_q && (disp_valid_p3 || disp_valid_p2)) ||
                      (disp_valid_p3 && disp_valid_p2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_q <= '0;
      skid_q <= '0;
    end else begin
      if (skid_valid_q) begin
        disp_q <= skid_q;
      end else if (disp_valid_p3) begin
        disp_q <= disp_p3;
      end else if (disp_valid_p2) begin
        disp_q <= disp_p2;
      end
      if (skid_valid_q && disp_valid_p3) begin
        skid_q <= disp_p3;
      end else if ((skid_valid_q || disp_valid_p3) && disp_valid_p2) begin
        skid_q <= disp_p2;
      end
    end
  end

  assign pipe_disp_valid = disp_valid_q;
  assign pipe_disp = disp_q;

  // Log errors at P3
  // A denial, a BIRSP that no BI waits for, or a taken dirty BIRSP with poison
  // makes a record.
  assign bi_unexpected_p3 = birsp_p3_q && (!FEATURE_SF || !bi_pipe_rsp_expected_p3);
  assign bi_poison_p3     = FEATURE_SF && birsp_p3_q && bi_pipe_rsp_expected_p3 &&
                            op_p3_q.tag[BirspDirtyBit] && op_p3_q.tag[BirspPoisonBit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= denied_p3_q || bi_unexpected_p3 || bi_poison_p3;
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
    end else if (valid_p3_q) begin
      err_q.source <= SRC_HOME;
      err_q.kind   <= !birsp_p3_q ? ERR_DENIED : bi_poison_p3 ? ERR_BI_POISON : ERR_BI_UNEXPECTED;
      err_q.host   <= op_p3_q.host;
      err_q.tag    <= birsp_p3_q ? TagW'(op_p3_q.tag[BiIdW-1:0]) : op_p3_q.tag;
      err_q.port   <= top_home_index;
      err_q.addr   <= bi_unexpected_p3 ? '0 : HpaW'({op_p3_q.line, LineOffsetW'(0)});
    end
  end

  assign pipe_ras_err_valid = err_valid_q;
  assign pipe_ras_err       = err_q;

  // Unused P3 fields
  logic unused_pipe;
  assign unused_pipe = ^{op_p3_q.source, op_p3_q.entry, op_p3_q.bg_kind, sf_pipe_result_p3.tracked};

endmodule
