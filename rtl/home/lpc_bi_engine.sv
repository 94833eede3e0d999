// Home back-invalidate engine

module lpc_bi_engine
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS    = 4,
  parameter  int unsigned LINE_W       = 30,
  parameter  int unsigned ENTRY_W      = 6,
  parameter  int unsigned WAIT_ENTRIES = 60,
  parameter  int unsigned BUF_BASE     = 68,
  localparam int unsigned SlotW        = $clog2(BiSlots),
  localparam int unsigned QueueDepth   = WAIT_ENTRIES,
  localparam int unsigned QueueLevelW  = $clog2(QueueDepth + 1),
  localparam int unsigned WaitQueues   = 2,
  localparam int unsigned SlotQueue    = 0,
  localparam int unsigned EvictQueue   = 1
) (
  input logic clk,
  input logic rst_n,

  // Home number
  input logic [MediaW-1:0] top_home_index,

  // Slot room at P3
  input  logic [ENTRY_W-1:0] pipe_bi_entry_p3,
  input  logic               pipe_bi_turn_p3,
  output logic               bi_pipe_slot_ok_p3,
  output logic               bi_pipe_evict_ok_p3,
  output logic [  SlotW-1:0] bi_pipe_free_slot_p3,
  output logic [  SlotW-1:0] bi_pipe_evict_slot_p3,

  // Launch and waits at P3
  input logic                     pipe_bi_evict_valid_p3,
  input logic       [ LINE_W-1:0] pipe_bi_evict_line_p3,
  input logic       [ LINE_W-1:0] pipe_bi_evict_hand_line_p3,
  input logic       [ENTRY_W-1:0] pipe_bi_evict_hand_entry_p3,
  input logic                     pipe_bi_launch_valid_p3,
  input bi_launch_t               pipe_bi_launch_p3,
  input logic                     pipe_bi_wait_valid_p3,
  input logic                     pipe_bi_wait_way_p3,

  // BIREQ toward the response crossbar
  output logic                       home_xbar_bireq_valid,
  output bireq_msg_t                 home_xbar_bireq,
  input  logic       [NUM_HOSTS-1:0] xbar_home_bireq_ready,

  // BIRSP line lookup at P0
  input  bi_id_t              arb_bi_rsp_id_p0,
  output logic   [LINE_W-1:0] bi_arb_rsp_line_p0,

  // BIRSP check at P2
  input  logic                       pipe_bi_rsp_valid_p2,
  input  bi_id_t                     pipe_bi_rsp_id_p2,
  input  logic   [        HostW-1:0] pipe_bi_rsp_host_p2,
  input  logic   [       LINE_W-1:0] pipe_bi_rsp_line_p2,
  output logic                       bi_pipe_rsp_data_p2,
  output logic   [TrackerIndexW-1:0] bi_pipe_rsp_wbuf_p2,

  // Eviction record lookup at P3
  input  logic [  SlotW-1:0] pipe_bi_slot_p3,
  output logic [ LINE_W-1:0] bi_pipe_hand_line_p3,
  output logic [ENTRY_W-1:0] bi_pipe_hand_entry_p3,

  // BIRSP at P3
  input  logic                   pipe_bi_rsp_valid_p3,
  input  bi_id_t                 pipe_bi_rsp_id_p3,
  input  logic     [  HostW-1:0] pipe_bi_rsp_host_p3,
  input  logic                   pipe_bi_rsp_dirty_p3,
  input  logic                   pipe_bi_rsp_poison_p3,
  output logic                   bi_pipe_rsp_expected_p3,
  output logic                   bi_pipe_rsp_last_p3,
  output sf_kind_e               bi_pipe_rsp_owner_kind_p3,
  output logic     [  HostW-1:0] bi_pipe_rsp_owner_host_p3,
  output logic     [ENTRY_W-1:0] bi_pipe_rsp_owner_p3,

  // BI phase end
  output logic               bi_trk_done_valid,
  output logic [ENTRY_W-1:0] bi_trk_done_entry,
  output logic               bi_trk_done_dirty,
  output logic               bi_trk_done_poison,
  output logic               bi_trk_done_evict,
  output logic [ENTRY_W-1:0] bi_trk_done_hand_entry,
  output logic [  SlotW-1:0] bi_trk_done_slot,

  // Slot frees
  input logic             trk_bi_evict_free_valid,
  input logic [SlotW-1:0] trk_bi_evict_free_slot,
  input logic             trk_bi_data_free_valid,
  input logic [SlotW-1:0] trk_bi_data_free_slot,

  // Wake of a waiting entry
  output logic               bi_trk_wake_valid,
  output logic [ENTRY_W-1:0] bi_trk_wake_entry
);

  // Slot state
  logic     [     BiSlots-1:0]                valid_q;
  logic     [     BiSlots-1:0]                active_q;
  logic     [     BiSlots-1:0][NUM_HOSTS-1:0] pending_q;
  logic     [     BiSlots-1:0][NUM_HOSTS-1:0] unsent_q;
  logic     [     BiSlots-1:0]                dirty_q;
  logic     [     BiSlots-1:0]                poison_q;
  logic     [     BiSlots-1:0]                merge_q;
  logic     [      LINE_W-1:0]                line_q            [   BiSlots];
  logic     [     ENTRY_W-1:0]                owner_q           [   BiSlots];
  sf_kind_e                                   owner_kind_q      [   BiSlots];
  logic     [       HostW-1:0]                owner_host_q      [   BiSlots];
  logic     [      LINE_W-1:0]                hand_line_q       [   BiSlots];
  logic     [     ENTRY_W-1:0]                hand_entry_q      [   BiSlots];

  logic     [     BiSlots-1:0]                valid_d;
  logic     [     BiSlots-1:0]                active_d;
  logic     [     BiSlots-1:0][NUM_HOSTS-1:0] pending_d;
  logic     [     BiSlots-1:0][NUM_HOSTS-1:0] unsent_d;
  logic     [     BiSlots-1:0]                dirty_d;
  logic     [     BiSlots-1:0]                poison_d;
  logic                                       slot_update;

  // Free slots
  logic     [  BiReqSlots-1:0]                req_free;
  logic     [EvictEntries-1:0]                evict_free;
  logic                                       req_any;
  logic                                       evict_any;
  logic     [       SlotW-1:0]                req_slot;
  logic     [       SlotW-1:0]                evict_slot;

  // Wait queues
  // A queue needs only WAIT_ENTRIES places, because only request entries wait,
  // each in one queue at a time.
  logic     [  WaitQueues-1:0]                queue_push;
  logic     [  WaitQueues-1:0]                queue_pop;
  logic     [  WaitQueues-1:0]                queue_empty;
  logic     [  WaitQueues-1:0]                queue_full;
  logic     [     ENTRY_W-1:0]                queue_head        [WaitQueues];
  logic     [ QueueLevelW-1:0]                queue_level       [WaitQueues];
  logic     [  WaitQueues-1:0]                held_q;
  logic     [     ENTRY_W-1:0]                holder_q          [WaitQueues];
  logic     [  WaitQueues-1:0]                room;
  logic     [  WaitQueues-1:0]                holder_turn;

  // BIREQ pick
  logic     [     BiSlots-1:0]                send_req;
  logic     [     BiSlots-1:0]                send_grant;
  logic                                       send_any;
  logic     [       SlotW-1:0]                send_slot;
  logic     [   NUM_HOSTS-1:0]                send_hosts;
  logic     [   NUM_HOSTS-1:0]                send_host_bit;
  logic     [       HostW-1:0]                send_host;

  // BIRSP check at P2 and take at P3
  logic     [       SlotW-1:0]                check_slot_p2;
  logic     [   NUM_HOSTS-1:0]                check_host_bit_p2;
  logic                                       check_ok_p2;
  logic                                       rsp_ok_q;
  logic     [       SlotW-1:0]                rsp_slot;
  logic     [   NUM_HOSTS-1:0]                rsp_host_bit;
  logic                                       rsp_take;
  logic                                       rsp_last;

  logic                                       done_valid_q;
  logic     [       SlotW-1:0]                done_slot_q;

  if (WAIT_ENTRIES == 0 || WAIT_ENTRIES + EvictEntries > (1 << ENTRY_W)) begin : g_bad_wait_entries
    $error("WAIT_ENTRIES and the eviction entries must fit in ENTRY_W bits");
  end

  function automatic logic [NUM_HOSTS-1:0] host_bit(logic [HostW-1:0] host);
    logic [NUM_HOSTS-1:0] value;
    value = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      value[h] = (host == HostW'(h));
    end
    return value;
  endfunction

  // Find the lowest free slots
  always_comb begin
    req_slot   = '0;
    evict_slot = '0;
    for (int unsigned s = 0; s < BiReqSlots; s++) begin
      req_free[s] = !valid_q[s];
    end
    for (int unsigned s = 0; s < EvictEntries; s++) begin
      evict_free[s] = !valid_q[BiReqSlots+s];
    end
    for (int signed s = BiReqSlots - 1; s >= 0; s--) begin
      if (req_free[s]) begin
        req_slot = SlotW'(s);
      end
    end
    for (int signed s = EvictEntries - 1; s >= 0; s--) begin
      if (evict_free[s]) begin
        evict_slot = SlotW'(BiReqSlots + s);
      end
    end
  end

  assign req_any = |req_free;
  assign evict_any = |evict_free;

  // A held slot belongs to its woken entry, and a newcomer queues behind waiters
  assign room[SlotQueue] = req_any && !(held_q[SlotQueue] && $countones(req_free) == 1);
  assign room[EvictQueue] = evict_any && !(held_q[EvictQueue] && $countones(evict_free) == 1);
  for (genvar q = 0; q < WaitQueues; q++) begin : g_holder
    assign holder_turn[q] = held_q[q] && pipe_bi_turn_p3 && (holder_q[q] == pipe_bi_entry_p3);
  end

  assign bi_pipe_slot_ok_p3 = holder_turn[SlotQueue] || (room[SlotQueue] && queue_empty[SlotQueue]);
  assign bi_pipe_evict_ok_p3 = holder_turn[EvictQueue] ||
                               (room[EvictQueue] && queue_empty[EvictQueue]);
  assign bi_pipe_free_slot_p3 = req_slot;
  assign bi_pipe_evict_slot_p3 = evict_slot;

  // Queue entries without room
  assign queue_push[SlotQueue] = pipe_bi_wait_valid_p3 && !pipe_bi_wait_way_p3;
  assign queue_push[EvictQueue] = pipe_bi_wait_valid_p3 && pipe_bi_wait_way_p3;

  for (genvar q = 0; q < WaitQueues; q++) begin : g_queue
    lpc_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QueueDepth)
    ) u_wait_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push[q]),
      .push_data(pipe_bi_entry_p3),
      .pop      (queue_pop[q]),
      .pop_data (queue_head[q]),
      .full     (queue_full[q]),
      .empty    (queue_empty[q]),
      .level    (queue_level[q])
    );

    // Wake the head and hold its resource
    // One entry wakes per cycle, so the eviction queue yields to the slot queue.
    if (q == SlotQueue) begin : g_slot_pop
      assign queue_pop[q] = !queue_empty[q] && !held_q[q] && req_any;
    end else begin : g_way_pop
      assign queue_pop[q] = !queue_empty[q] && !held_q[q] && evict_any && !queue_pop[SlotQueue];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[q]   <= 1'b0;
        holder_q[q] <= '0;
      end else if (queue_pop[q]) begin
        held_q[q]   <= 1'b1;
        holder_q[q] <= queue_head[q];
      end else if (holder_turn[q]) begin
        held_q[q] <= 1'b0;
      end
    end
  end

  assign bi_trk_wake_valid = |queue_pop;
  assign bi_trk_wake_entry = queue_pop[SlotQueue] ? queue_head[SlotQueue] : queue_head[EvictQueue];

  // Pick a BI to send
  always_comb begin
    for (int unsigned s = 0; s < BiSlots; s++) begin
      send_req[s] = |(unsent_q[s] & xbar_home_bireq_ready);
    end
  end

  lpc_rr_arb #(
    .N(BiSlots)
  ) u_send_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (send_req),
    .advance    (1'b1),
    .grant      (send_grant),
    .grant_valid(send_any),
    .grant_index(send_slot)
  );

  always_comb begin
    send_hosts = '0;
    for (int unsigned s = 0; s < BiSlots; s++) begin
      send_hosts |= send_grant[s] ? (unsent_q[s] & xbar_home_bireq_ready) : '0;
    end
    send_host_bit = send_hosts & ~(send_hosts - 1'b1);
    send_host     = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      send_host |= send_host_bit[h] ? HostW'(h) : '0;
    end
  end

  assign home_xbar_bireq_valid = send_any;
  assign home_xbar_bireq.host = send_host;
  assign home_xbar_bireq.home = top_home_index;
  assign home_xbar_bireq.line = LocalLineW'(line_q[send_slot]);
  assign home_xbar_bireq.id = bi_id_t'({top_home_index, BiSlotW'(send_slot)});

  // Look up the BIRSP line
  assign bi_arb_rsp_line_p0 = line_q[SlotW'(arb_bi_rsp_id_p0[BiSlotW-1:0])];

  // Take a checked BIRSP
  assign rsp_slot = SlotW'(pipe_bi_rsp_id_p3[BiSlotW-1:0]);
  assign rsp_host_bit = host_bit(pipe_bi_rsp_host_p3);
  assign rsp_take = pipe_bi_rsp_valid_p3 && rsp_ok_q;
  assign rsp_last = ((pending_q[rsp_slot] & ~rsp_host_bit) == '0);

  assign bi_pipe_rsp_expected_p3 = rsp_take;
  assign bi_pipe_rsp_last_p3 = rsp_last;
  assign bi_pipe_rsp_owner_kind_p3 = owner_kind_q[rsp_slot];
  assign bi_pipe_rsp_owner_host_p3 = owner_host_q[rsp_slot];
  assign bi_pipe_rsp_owner_p3 = owner_q[rsp_slot];

  // Check a BIRSP at P2
  // The check sees the slot as P3 will find it. The line looked up at P0 must
  // still be the slot's, so that a late answer never reaches a slot launched
  // again, and the answer now at P3 is folded in, so that a repeated answer
  // right behind it writes no data.
  assign check_slot_p2 = SlotW'(pipe_bi_rsp_id_p2[BiSlotW-1:0]);
  assign check_host_bit_p2 = host_bit(pipe_bi_rsp_host_p2);
  assign check_ok_p2 = pipe_bi_rsp_valid_p2 &&
                       (pipe_bi_rsp_id_p2[BiSlotW-1:0] < BiSlotW'(BiSlots)) &&
                       (pipe_bi_rsp_id_p2[BiIdW-1:BiSlotW] == top_home_index) &&
                       active_q[check_slot_p2] &&
                       ((pending_q[check_slot_p2] & check_host_bit_p2) != '0) &&
                       (line_q[check_slot_p2] == pipe_bi_rsp_line_p2) &&
                       !(rsp_take && (rsp_slot == check_slot_p2) &&
                         (rsp_last || (rsp_host_bit == check_host_bit_p2)));

  // Place the dirty data
  // The dirty data of a read or an eviction goes to the owner's slot, and that
  // under a partial write to the BI slot's own write-buffer slot. It is dropped
  // under a full write or a zero write, whose own data is newer.
  assign bi_pipe_rsp_wbuf_p2 = merge_q[check_slot_p2] ?
                               TrackerIndexW'(BUF_BASE) + TrackerIndexW'(check_slot_p2) :
                               TrackerIndexW'(owner_q[check_slot_p2]);
  assign bi_pipe_rsp_data_p2 = check_ok_p2 &&
                               (merge_q[check_slot_p2] ||
                                (owner_kind_q[check_slot_p2] inside
                                 {SF_RD_NC, SF_RD_S, SF_RD_E, SF_EVICT}));

  assign bi_pipe_hand_line_p3 = hand_line_q[pipe_bi_slot_p3];
  assign bi_pipe_hand_entry_p3 = hand_entry_q[pipe_bi_slot_p3];

  // Next slot state
  always_comb begin
    logic [SlotW-1:0] launch_slot;
    valid_d     = valid_q;
    active_d    = active_q;
    pending_d   = pending_q;
    unsent_d    = unsent_q;
    dirty_d     = dirty_q;
    poison_d    = poison_q;
    launch_slot = pipe_bi_launch_p3.slot;

    // Mark the sent BIREQ
    if (send_any) begin
      unsent_d[send_slot] = unsent_q[send_slot] & ~send_host_bit;
    end

    // Reserve an eviction slot
    if (pipe_bi_evict_valid_p3) begin
      valid_d[evict_slot]  = 1'b1;
      active_d[evict_slot] = 1'b0;
    end

    // Launch BIs at the turn
    if (pipe_bi_launch_valid_p3) begin
      valid_d[launch_slot]   = 1'b1;
      active_d[launch_slot]  = 1'b1;
      pending_d[launch_slot] = pipe_bi_launch_p3.targets[NUM_HOSTS-1:0];
      unsent_d[launch_slot]  = pipe_bi_launch_p3.targets[NUM_HOSTS-1:0];
      dirty_d[launch_slot]   = 1'b0;
      poison_d[launch_slot]  = 1'b0;
    end

    // Take a BIRSP
    if (rsp_take) begin
      pending_d[rsp_slot] = pending_q[rsp_slot] & ~rsp_host_bit;
      dirty_d[rsp_slot]   = dirty_q[rsp_slot] || pipe_bi_rsp_dirty_p3;
      poison_d[rsp_slot]  = poison_q[rsp_slot] || (pipe_bi_rsp_dirty_p3 && pipe_bi_rsp_poison_p3);
      // A partial write that got dirty data keeps its slot until that data is written
      if (rsp_last) begin
        active_d[rsp_slot] = 1'b0;
        if (rsp_slot < SlotW'(BiReqSlots) &&
            !(merge_q[rsp_slot] && (dirty_q[rsp_slot] || pipe_bi_rsp_dirty_p3))) begin
          valid_d[rsp_slot] = 1'b0;
        end
      end
    end

    // Free eviction slots
    if (trk_bi_evict_free_valid) begin
      valid_d[trk_bi_evict_free_slot] = 1'b0;
    end
    if (trk_bi_data_free_valid) begin
      valid_d[trk_bi_data_free_slot] = 1'b0;
    end
  end

  assign slot_update = send_any || pipe_bi_evict_valid_p3 || pipe_bi_launch_valid_p3 || rsp_take ||
                       trk_bi_evict_free_valid || trk_bi_data_free_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      active_q  <= '0;
      pending_q <= '0;
      unsent_q  <= '0;
      dirty_q   <= '0;
      poison_q  <= '0;
    end else if (slot_update) begin
      valid_q   <= valid_d;
      active_q  <= active_d;
      pending_q <= pending_d;
      unsent_q  <= unsent_d;
      dirty_q   <= dirty_d;
      poison_q  <= poison_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_slot_q  <= '0;
      rsp_ok_q     <= 1'b0;
    end else begin
      done_valid_q <= rsp_take && rsp_last;
      rsp_ok_q     <= check_ok_p2;
      if (rsp_take && rsp_last) begin
        done_slot_q <= rsp_slot;
      end
    end
  end

  // Slot payload
  // Every field is read by a compare or as an entry index, so all are reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q <= '0;
      for (int unsigned s = 0; s < BiSlots; s++) begin
        line_q[s]       <= '0;
        owner_q[s]      <= '0;
        owner_kind_q[s] <= SF_RD_NC;
        owner_host_q[s] <= '0;
        hand_line_q[s]  <= '0;
        hand_entry_q[s] <= '0;
      end
    end else begin
      if (pipe_bi_evict_valid_p3) begin
        line_q[evict_slot]       <= pipe_bi_evict_line_p3;
        hand_line_q[evict_slot]  <= pipe_bi_evict_hand_line_p3;
        hand_entry_q[evict_slot] <= pipe_bi_evict_hand_entry_p3;
      end
      if (pipe_bi_launch_valid_p3) begin
        line_q[pipe_bi_launch_p3.slot]       <= LINE_W'(pipe_bi_launch_p3.line);
        owner_q[pipe_bi_launch_p3.slot]      <= ENTRY_W'(pipe_bi_launch_p3.owner);
        owner_kind_q[pipe_bi_launch_p3.slot] <= pipe_bi_launch_p3.owner_kind;
        owner_host_q[pipe_bi_launch_p3.slot] <= pipe_bi_launch_p3.owner_host;
        merge_q[pipe_bi_launch_p3.slot]      <= pipe_bi_launch_p3.merge;
      end
    end
  end

  // Report the BI phase end
  assign bi_trk_done_valid      = done_valid_q;
  assign bi_trk_done_entry      = owner_q[done_slot_q];
  assign bi_trk_done_dirty      = dirty_q[done_slot_q];
  assign bi_trk_done_poison     = poison_q[done_slot_q];
  assign bi_trk_done_evict      = (done_slot_q >= SlotW'(BiReqSlots));
  assign bi_trk_done_hand_entry = hand_entry_q[done_slot_q];
  assign bi_trk_done_slot       = done_slot_q;

  logic unused_engine;
  assign unused_engine = ^{
    queue_full,
    queue_level[SlotQueue],
    queue_level[EvictQueue],
    arb_bi_rsp_id_p0,
    pipe_bi_rsp_id_p3[BiIdW-1:BiSlotW]
  };

endmodule
