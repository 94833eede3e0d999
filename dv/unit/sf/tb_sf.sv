// Snoop filter and BI engine testbench

module tb_sf
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS  = 4,
  parameter int unsigned SF_SETS    = 512,
  parameter int unsigned LINE_W     = 30,
  parameter int unsigned ENTRY_W    = 6,
  parameter int unsigned HOME_INDEX = 3,
  parameter int unsigned BUF_BASE   = 1 << ENTRY_W,
  parameter int unsigned HOT_SETS   = 2,
  parameter int unsigned HOT_TAGS   = 20,
  parameter int unsigned RANDOM_OPS = 5000
);

  localparam int unsigned SetW = $clog2(SF_SETS);
  localparam int unsigned SlotW = $clog2(BiSlots);
  localparam int unsigned Entries = 1 << ENTRY_W;
  localparam int unsigned ReqEntries = Entries - EvictEntries;
  localparam int unsigned EvictBase = Entries - EvictEntries;
  localparam longint WatchdogCycles = 2000000;
  localparam int MaxErrors = 10;
  localparam int WakeLimit = 16;
  localparam int BireqLimit = 64;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [MaxHosts-1:0] hosts_t;

  // Clock, reset and watchdog
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Snoop filter ports
  logic                     sf_pipe_ready;
  logic                     pipe_sf_read_p1;
  line_t                    pipe_sf_line_p1;
  logic                     sf_pipe_stall_p1;
  logic                     pipe_sf_turn_p3;
  sf_op_t                   pipe_sf_op_p3;
  sf_result_t               sf_pipe_result_p3;

  // BI engine ports
  logic       [ENTRY_W-1:0] pipe_bi_entry_p3;
  logic                     pipe_bi_turn_p3;
  logic                     bi_pipe_slot_ok_p3;
  logic                     bi_pipe_evict_ok_p3;
  logic       [  SlotW-1:0] bi_pipe_free_slot_p3;
  logic       [  SlotW-1:0] bi_pipe_evict_slot_p3;
  logic                     pipe_bi_evict_valid_p3;
  line_t                    pipe_bi_evict_line_p3;
  line_t                    pipe_bi_evict_hand_line_p3;
  logic       [ENTRY_W-1:0] pipe_bi_evict_hand_entry_p3;
  logic                     pipe_bi_launch_valid_p3;
  bi_launch_t               pipe_bi_launch_p3;
  logic                     pipe_bi_wait_valid_p3;
  logic                     pipe_bi_wait_way_p3;
  logic                     home_xbar_bireq_valid;
  bireq_msg_t               home_xbar_bireq;
  logic     [NUM_HOSTS-1:0] xbar_home_bireq_ready;
  bi_id_t                   arb_bi_rsp_id_p0;
  line_t                    bi_arb_rsp_line_p0;
  logic                     pipe_bi_rsp_valid_p3;
  bi_id_t                   pipe_bi_rsp_id_p3;
  logic       [  HostW-1:0] pipe_bi_rsp_host_p3;
  logic                     pipe_bi_rsp_dirty_p3;
  logic                     pipe_bi_rsp_poison_p3;
  logic                     bi_pipe_rsp_expected_p3;
  logic                     bi_pipe_rsp_last_p3;
  sf_kind_e                 bi_pipe_rsp_owner_kind_p3;
  logic       [  HostW-1:0] bi_pipe_rsp_owner_host_p3;
  logic       [ENTRY_W-1:0] bi_pipe_rsp_owner_p3;
  logic                     pipe_bi_rsp_valid_p2;
  bi_id_t                   pipe_bi_rsp_id_p2;
  logic       [  HostW-1:0] pipe_bi_rsp_host_p2;
  line_t                    pipe_bi_rsp_line_p2;
  logic                     bi_pipe_rsp_data_p2;
  logic [TrackerIndexW-1:0] bi_pipe_rsp_wbuf_p2;
  logic       [  SlotW-1:0] pipe_bi_slot_p3;
  line_t                    bi_pipe_hand_line_p3;
  logic       [ENTRY_W-1:0] bi_pipe_hand_entry_p3;
  logic                     bi_trk_done_valid;
  logic       [ENTRY_W-1:0] bi_trk_done_entry;
  logic                     bi_trk_done_dirty;
  logic                     bi_trk_done_poison;
  logic                     bi_trk_done_evict;
  logic       [ENTRY_W-1:0] bi_trk_done_hand_entry;
  logic       [  SlotW-1:0] bi_trk_done_slot;
  logic                     trk_bi_data_free_valid;
  logic       [  SlotW-1:0] trk_bi_data_free_slot;
  logic                     trk_bi_evict_free_valid;
  logic       [  SlotW-1:0] trk_bi_evict_free_slot;
  logic                     bi_trk_wake_valid;
  logic       [ENTRY_W-1:0] bi_trk_wake_entry;

  lpc_snoop_filter #(
    .NUM_HOSTS(NUM_HOSTS),
    .SF_SETS  (SF_SETS),
    .LINE_W   (LINE_W)
  ) u_sf (
    .clk              (clk),
    .rst_n            (rst_n),
    .sf_pipe_ready    (sf_pipe_ready),
    .pipe_sf_read_p1  (pipe_sf_read_p1),
    .pipe_sf_line_p1  (pipe_sf_line_p1),
    .sf_pipe_stall_p1 (sf_pipe_stall_p1),
    .pipe_sf_turn_p3  (pipe_sf_turn_p3),
    .pipe_sf_op_p3    (pipe_sf_op_p3),
    .sf_pipe_result_p3(sf_pipe_result_p3)
  );

  lpc_bi_engine #(
    .NUM_HOSTS   (NUM_HOSTS),
    .LINE_W      (LINE_W),
    .ENTRY_W     (ENTRY_W),
    .WAIT_ENTRIES(ReqEntries),
    .BUF_BASE    (BUF_BASE)
  ) u_bi (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .top_home_index             (MediaW'(HOME_INDEX)),
    .pipe_bi_entry_p3           (pipe_bi_entry_p3),
    .pipe_bi_turn_p3            (pipe_bi_turn_p3),
    .bi_pipe_slot_ok_p3         (bi_pipe_slot_ok_p3),
    .bi_pipe_evict_ok_p3        (bi_pipe_evict_ok_p3),
    .bi_pipe_free_slot_p3       (bi_pipe_free_slot_p3),
    .bi_pipe_evict_slot_p3      (bi_pipe_evict_slot_p3),
    .pipe_bi_evict_valid_p3     (pipe_bi_evict_valid_p3),
    .pipe_bi_evict_line_p3      (pipe_bi_evict_line_p3),
    .pipe_bi_evict_hand_line_p3 (pipe_bi_evict_hand_line_p3),
    .pipe_bi_evict_hand_entry_p3(pipe_bi_evict_hand_entry_p3),
    .pipe_bi_launch_valid_p3    (pipe_bi_launch_valid_p3),
    .pipe_bi_launch_p3          (pipe_bi_launch_p3),
    .pipe_bi_wait_valid_p3      (pipe_bi_wait_valid_p3),
    .pipe_bi_wait_way_p3        (pipe_bi_wait_way_p3),
    .home_xbar_bireq_valid      (home_xbar_bireq_valid),
    .home_xbar_bireq            (home_xbar_bireq),
    .xbar_home_bireq_ready      (xbar_home_bireq_ready),
    .arb_bi_rsp_id_p0           (arb_bi_rsp_id_p0),
    .bi_arb_rsp_line_p0         (bi_arb_rsp_line_p0),
    .pipe_bi_rsp_valid_p2       (pipe_bi_rsp_valid_p2),
    .pipe_bi_rsp_id_p2          (pipe_bi_rsp_id_p2),
    .pipe_bi_rsp_host_p2        (pipe_bi_rsp_host_p2),
    .pipe_bi_rsp_line_p2        (pipe_bi_rsp_line_p2),
    .bi_pipe_rsp_data_p2        (bi_pipe_rsp_data_p2),
    .bi_pipe_rsp_wbuf_p2        (bi_pipe_rsp_wbuf_p2),
    .pipe_bi_slot_p3            (pipe_bi_slot_p3),
    .bi_pipe_hand_line_p3       (bi_pipe_hand_line_p3),
    .bi_pipe_hand_entry_p3      (bi_pipe_hand_entry_p3),
    .pipe_bi_rsp_valid_p3       (pipe_bi_rsp_valid_p3),
    .pipe_bi_rsp_id_p3          (pipe_bi_rsp_id_p3),
    .pipe_bi_rsp_host_p3        (pipe_bi_rsp_host_p3),
    .pipe_bi_rsp_dirty_p3       (pipe_bi_rsp_dirty_p3),
    .pipe_bi_rsp_poison_p3      (pipe_bi_rsp_poison_p3),
    .bi_pipe_rsp_expected_p3    (bi_pipe_rsp_expected_p3),
    .bi_pipe_rsp_last_p3        (bi_pipe_rsp_last_p3),
    .bi_pipe_rsp_owner_kind_p3  (bi_pipe_rsp_owner_kind_p3),
    .bi_pipe_rsp_owner_host_p3  (bi_pipe_rsp_owner_host_p3),
    .bi_pipe_rsp_owner_p3       (bi_pipe_rsp_owner_p3),
    .bi_trk_done_valid          (bi_trk_done_valid),
    .bi_trk_done_entry          (bi_trk_done_entry),
    .bi_trk_done_dirty          (bi_trk_done_dirty),
    .bi_trk_done_poison         (bi_trk_done_poison),
    .bi_trk_done_evict          (bi_trk_done_evict),
    .bi_trk_done_hand_entry     (bi_trk_done_hand_entry),
    .bi_trk_done_slot           (bi_trk_done_slot),
    .trk_bi_data_free_valid     (trk_bi_data_free_valid),
    .trk_bi_data_free_slot      (trk_bi_data_free_slot),
    .trk_bi_evict_free_valid    (trk_bi_evict_free_valid),
    .trk_bi_evict_free_slot     (trk_bi_evict_free_slot),
    .bi_trk_wake_valid          (bi_trk_wake_valid),
    .bi_trk_wake_entry          (bi_trk_wake_entry)
  );

  // Model snoop-filter ways
  typedef struct {
    bit     valid;
    line_t  line;
    hosts_t sharers;
    bit     excl;
    bit     busy;
    bit     victim;
  } way_t;

  way_t model_way[SF_SETS][SfWays];
  bit   model_changed;

  // Model BI slots and queues
  typedef enum int {
    SLOT_FREE,
    SLOT_RESERVED,
    SLOT_RUNNING,
    SLOT_FREEING,
    SLOT_DATA
  } slot_state_e;

  typedef struct {
    slot_state_e state;
    line_t       line;
    hosts_t      pending;
    hosts_t      unsent;
    hosts_t      dirty_ok;
    int          owner;
    sf_kind_e    owner_kind;
    int          owner_host;
    bit          merge;
    bit          dirty;
    bit          poison;
    line_t       hand_line;
    int          hand_entry;
  } slot_t;

  slot_t slots[BiSlots];
  hosts_t ghost_unsent[BiSlots];
  int    slot_queue[$];
  int    way_queue[$];
  bit    held_slot[Entries];
  bit    held_evict[Entries];
  int    slot_ready_cycles;
  int    way_ready_cycles;

  // Done next cycle
  typedef struct {
    bit valid;
    int entry;
    bit dirty;
    bit poison;
    bit evict;
    int hand_entry;
    int slot;
  } done_t;

  done_t done_next;

  // Testbench tracker
  typedef enum int {
    ENT_FREE,
    ENT_PIPE,
    ENT_BLOCKED,
    ENT_BI,
    ENT_PARKED,
    ENT_QUEUED,
    ENT_RELEASE
  } entry_state_e;

  typedef struct {
    entry_state_e state;
    sf_kind_e     kind;
    int           host;
    line_t        line;
    longint       seq;
    bit           linked;
    int           slot;
    line_t        hand_line;
    int           hand_entry;
    longint       release_at;
    bit           got_evict;
    bit           handed;
    bit           wait_way;
    bit           woken;
    longint       park_cycle;
    longint       park_turns;
    bit           merge;
  } entry_t;

  entry_t ents[Entries];
  longint next_seq;
  int     new_queue[$];
  int     replay_queue[$];
  int     evict_free_queue[$];
  int     data_free_queue[$];
  longint data_free_at[$];
  line_t  released_lines[$];

  // Pipeline stage contents
  typedef enum int {
    OP_NONE,
    OP_REQ,
    OP_RSP,
    OP_PRIVATE
  } op_type_e;

  typedef struct {
    op_type_e typ;
    int       entry;
    line_t    line;
    bit       read;
    bit       write;
    bi_id_t   id;
    int       host;
    bit       dirty;
    bit       poison;
    bit       injected;
    bit       changed;
    bit       ok;
    string    note;
  } pipe_op_t;

  pipe_op_t stage_p0, stage_p1, stage_p2, stage_p3, stage_p4;
  pipe_op_t rsp_queue[$];

  // Host models
  typedef struct {
    longint due;
    int     host;
    int     slot;
    line_t  line;
    bit     dirty;
    bit     poison;
  } answer_t;

  answer_t answers[$];
  bit      host_hold[MaxHosts];
  longint  hold_until[MaxHosts];
  int      ready_percent;
  int      answer_delay_max;
  int      dirty_percent;
  int      poison_percent;
  int      unexpected_percent;
  int      private_percent;
  int      release_delay_max;
  longint  last_bireq_cycle;

  // Line pool
  line_t   hot_lines[$];
  int      hot_set_index[HOT_SETS];

  // Coverage counts
  int cov_evict;
  int cov_evict_busy_set;
  int cov_victim_busy;
  int cov_park_way_queue;
  int cov_slot_wait;
  int cov_wake_slot;
  int cov_wake_way;
  int cov_handover_turn;
  int cov_handover_rsp;
  int cov_wb_owner;
  int cov_wb_stale;
  int cov_wb_crossing;
  int cov_done_dirty;
  int cov_done_poison;
  int cov_unexpected;
  int cov_unexpected_free;
  int cov_unexpected_target;
  int cov_stale_line;
  int cov_rsp_stall_p4;
  int cov_rsp_stall_p23;
  int cov_req_stall_p4;
  int cov_stall_not_turn;
  int cov_rsp_beside_write;
  int cov_no_turn;
  int cov_bi_launch;
  int cov_bireq;
  int cov_full_set_alloc;
  int cov_max_busy_ways;
  int cov_replay_served;
  int done_slot_now;
  int cov_done_dirty_evict;
  int cov_slot_reuse;
  int cov_merge_dirty;
  longint turns_taken;
  longint park_longest;
  longint park_most_turns;
  bit debug;

  // Reporting
  function automatic void fail(string msg);
    errors++;
    $display("ERROR: [%0d] %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED with %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic int set_of(line_t line);
    return int'(line) & (int'(SF_SETS) - 1);
  endfunction

  function automatic hosts_t host_bit(int host);
    return hosts_t'(1) << host;
  endfunction

  function automatic string kind_name(sf_kind_e kind);
    return kind.name();
  endfunction

  // Snoop-filter decision
  function automatic int find_way(line_t line);
    int set;
    set = set_of(line);
    for (int w = 0; w < int'(SfWays); w++) begin
      if (model_way[set][w].valid && model_way[set][w].line == line) begin
        return w;
      end
    end
    return -1;
  endfunction

  function automatic int free_way(int set);
    for (int w = 0; w < int'(SfWays); w++) begin
      if (!model_way[set][w].valid) begin
        return w;
      end
    end
    return -1;
  endfunction

  function automatic int victim_way(int set);
    for (int w = 0; w < int'(SfWays); w++) begin
      if (!model_way[set][w].victim && !model_way[set][w].busy) begin
        return w;
      end
    end
    for (int w = 0; w < int'(SfWays); w++) begin
      if (!model_way[set][w].victim) begin
        return w;
      end
    end
    return -1;
  endfunction

  // Remove sharers
  function automatic void drop_if_empty(int set, int w);
    if (model_way[set][w].sharers == '0) begin
      model_way[set][w].excl = 1'b0;
      if (!model_way[set][w].victim) begin
        model_way[set][w].valid = 1'b0;
      end
    end
  endfunction

  // Owner row without BIs
  function automatic void apply_plain(int set, int w, sf_kind_e kind, int host, line_t hand_line,
                                      ref sf_result_t res);
    case (kind)
      SF_RD_S: begin
        model_way[set][w].sharers |= host_bit(host);
        model_way[set][w].excl = 1'b0;
      end
      SF_RD_E: begin
        model_way[set][w].sharers = host_bit(host);
        model_way[set][w].excl    = 1'b1;
      end
      SF_WR: begin
        model_way[set][w].sharers &= host_bit(host);
        model_way[set][w].excl = 1'b0;
        drop_if_empty(set, w);
      end
      SF_ZERO: begin
        model_way[set][w].sharers = '0;
        drop_if_empty(set, w);
      end
      SF_EVICT: begin
        model_way[set][w] = '{
            valid: 1'b1,
            line: hand_line,
            sharers: '0,
            excl: 1'b0,
            busy: 1'b0,
            victim: 1'b0
        };
        res.handover = 1'b1;
      end
      default: begin
      end
    endcase
  endfunction

  // Decide one turn
  function automatic sf_result_t model_decide(line_t line, sf_op_t op, bit apply,
                                              output int way_used);
    sf_result_t res;
    way_t       saved          [SfWays];
    int         set;
    int         w;
    hosts_t     me;
    hosts_t     others;
    hosts_t     bi_targets;
    bit         needs_bi;
    set      = set_of(line);
    res      = '0;
    way_used = -1;
    for (int i = 0; i < int'(SfWays); i++) begin
      saved[i] = model_way[set][i];
    end
    w           = find_way(line);
    res.tracked = (w >= 0);
    me          = host_bit(int'(op.host));
    bi_targets  = '0;
    needs_bi    = 1'b0;

    if (w >= 0) begin
      others = model_way[set][w].sharers & ~me;
      case (op.kind)
        SF_RD_NC, SF_RD_S: begin
          if (model_way[set][w].excl && (model_way[set][w].sharers & me) == '0) begin
            needs_bi   = 1'b1;
            bi_targets = model_way[set][w].sharers;
          end
        end
        SF_RD_E, SF_WR: begin
          if (others != '0) begin
            needs_bi   = 1'b1;
            bi_targets = others;
          end
        end
        SF_ZERO, SF_EVICT: begin
          if (model_way[set][w].sharers != '0) begin
            needs_bi   = 1'b1;
            bi_targets = model_way[set][w].sharers;
          end
        end
        default: begin
        end
      endcase
    end
    way_used = w;

    if (op.kind == SF_BIRSP) begin
      if (w >= 0) begin
        model_way[set][w].sharers &= ~me;
        if (model_way[set][w].sharers == '0) begin
          model_way[set][w].excl = 1'b0;
        end
        if (op.last) begin
          model_way[set][w].busy = 1'b0;
          apply_plain(set, w, op.owner_kind, int'(op.owner_host), line_t'(op.hand_line), res);
        end
      end
    end else if (needs_bi) begin
      if (op.kind != SF_EVICT && !op.bi_ok) begin
        res.slot_wait = 1'b1;
      end else begin
        res.bi                 = 1'b1;
        res.targets            = bi_targets;
        model_way[set][w].busy = 1'b1;
      end
    end else if (w >= 0) begin
      case (op.kind)
        SF_WB: begin
          if (model_way[set][w].excl && model_way[set][w].sharers == me) begin
            res.owner = 1'b1;
            model_way[set][w].sharers = '0;
            drop_if_empty(set, w);
          end
        end
        SF_RD_NC: begin
        end
        default: apply_plain(set, w, op.kind, int'(op.host), line_t'(op.hand_line), res);
      endcase
    end else if (op.kind == SF_RD_S || op.kind == SF_RD_E) begin
      int f;
      f = free_way(set);
      if (f >= 0) begin
        model_way[set][f] = '{
            valid: 1'b1,
            line: line,
            sharers: me,
            excl: (op.kind == SF_RD_E),
            busy: 1'b0,
            victim: 1'b0
        };
        way_used = f;
      end else if (op.evict_ok) begin
        int v;
        v                        = victim_way(set);
        res.evict                = 1'b1;
        res.park                 = 1'b1;
        res.victim_line          = LocalLineW'(model_way[set][v].line);
        model_way[set][v].victim = 1'b1;
        way_used                 = v;
      end else begin
        res.park = 1'b1;
      end
    end

    model_changed = 1'b0;
    for (int i = 0; i < int'(SfWays); i++) begin
      if (model_way[set][i] != saved[i]) begin
        model_changed = 1'b1;
      end
    end
    if (!apply) begin
      for (int i = 0; i < int'(SfWays); i++) begin
        model_way[set][i] = saved[i];
      end
    end
    return res;
  endfunction

  function automatic int busy_ways(int set);
    int count;
    count = 0;
    for (int w = 0; w < int'(SfWays); w++) begin
      if (model_way[set][w].valid && model_way[set][w].busy) begin
        count++;
      end
    end
    return count;
  endfunction

  // BI slot functions
  function automatic int free_count(bit evict);
    int count;
    count = 0;
    for (int s = 0; s < int'(BiSlots); s++) begin
      if ((s >= int'(BiReqSlots)) == evict && slots[s].state == SLOT_FREE) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int held_count(bit evict);
    int count;
    count = 0;
    for (int e = 0; e < int'(Entries); e++) begin
      if (evict ? held_evict[e] : held_slot[e]) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit rsp_expected(int slot, int host);
    if (slot >= int'(BiSlots)) begin
      return 1'b0;
    end
    return slots[slot].state == SLOT_RUNNING && slots[slot].pending[host];
  endfunction

  // A BIRSP is taken only by a running slot that waits on its host for the
  // line that the BIRSP looked up at P0
  function automatic bit rsp_matches(int slot, int host, line_t line);
    return rsp_expected(slot, host) && slots[slot].line == line;
  endfunction

  function automatic slot_t blank_slot();
    slot_t s;
    s.state      = SLOT_FREE;
    s.line       = '0;
    s.pending    = '0;
    s.unsent     = '0;
    s.dirty_ok   = '0;
    s.owner      = 0;
    s.owner_kind = SF_RD_NC;
    s.owner_host = 0;
    s.merge      = 1'b0;
    s.dirty      = 1'b0;
    s.poison     = 1'b0;
    s.hand_line  = '0;
    s.hand_entry = 0;
    return s;
  endfunction

  // Tracker functions
  function automatic entry_t blank_entry();
    entry_t e;
    e.state      = ENT_FREE;
    e.kind       = SF_RD_NC;
    e.host       = 0;
    e.line       = '0;
    e.seq        = 0;
    e.linked     = 1'b0;
    e.slot       = 0;
    e.hand_line  = '0;
    e.hand_entry = 0;
    e.release_at = 0;
    e.got_evict  = 1'b0;
    e.handed     = 1'b0;
    e.wait_way   = 1'b0;
    e.woken      = 1'b0;
    e.park_cycle = 0;
    e.park_turns = 0;
    e.merge      = 1'b0;
    return e;
  endfunction

  function automatic bit is_head(int entry);
    for (int e = 0; e < int'(Entries); e++) begin
      if (e != entry && ents[e].linked && ents[e].line == ents[entry].line &&
          ents[e].seq < ents[entry].seq) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int free_entry();
    int pick[$];
    for (int e = 0; e < int'(ReqEntries); e++) begin
      if (ents[e].state == ENT_FREE) begin
        pick.push_back(e);
      end
    end
    if (pick.size() == 0) begin
      return -1;
    end
    return pick[$urandom_range(0, pick.size() - 1)];
  endfunction

  function automatic int busy_entries();
    int count;
    count = 0;
    for (int e = 0; e < int'(Entries); e++) begin
      if (ents[e].state != ENT_FREE) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void link_entry(int entry, line_t line);
    ents[entry].line   = line;
    ents[entry].seq    = next_seq;
    ents[entry].linked = 1'b1;
    next_seq++;
  endfunction

  // Create a request op
  function automatic int new_op(sf_kind_e kind, int host, line_t line);
    int e;
    e = free_entry();
    if (e < 0) begin
      return -1;
    end
    ents[e]       = blank_entry();
    ents[e].state = ENT_PIPE;
    ents[e].kind  = kind;
    ents[e].host  = host;
    link_entry(e, line);
    new_queue.push_back(e);
    return e;
  endfunction

  // A partial write is a write turn whose dirty answers are merged under it
  function automatic int new_partial(int host, line_t line);
    int e;
    e = new_op(SF_WR, host, line);
    if (e >= 0) begin
      ents[e].merge = 1'b1;
    end
    return e;
  endfunction

  function automatic void schedule_release(int entry, int delay);
    ents[entry].state      = ENT_RELEASE;
    ents[entry].release_at = cycle + longint'(delay);
  endfunction

  function automatic bit wb_outstanding(int host, line_t line);
    for (int e = 0; e < int'(ReqEntries); e++) begin
      if (ents[e].state != ENT_FREE && ents[e].kind == SF_WB && ents[e].host == host &&
          ents[e].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Cycle driver
  pipe_op_t bubble;

  function automatic pipe_op_t op_for_entry(int entry);
    pipe_op_t op;
    op       = bubble;
    op.typ   = OP_REQ;
    op.entry = entry;
    op.line  = ents[entry].line;
    op.read  = 1'b1;
    return op;
  endfunction

  function automatic pipe_op_t next_p0();
    pipe_op_t op;
    op = bubble;
    if (rsp_queue.size() > 0) begin
      op = rsp_queue.pop_front();
    end else if (replay_queue.size() > 0) begin
      op = op_for_entry(replay_queue.pop_front());
    end else if (new_queue.size() > 0 && $urandom_range(0, 99) >= private_percent) begin
      op = op_for_entry(new_queue.pop_front());
    end else if ($urandom_range(0, 99) < private_percent) begin
      op       = bubble;
      op.typ   = OP_PRIVATE;
      op.entry = -1;
    end
    return op;
  endfunction

  // Answer one BIREQ
  function automatic void host_answer(int host, int slot);
    answer_t a;
    a.host   = host;
    a.slot   = slot;
    a.line   = slots[slot].line;
    a.due    = cycle + 1 + longint'($urandom_range(0, answer_delay_max));
    a.dirty  = 1'b0;
    a.poison = 1'b0;
    if ((slots[slot].dirty_ok[host] || wb_outstanding(host, slots[slot].line)) &&
        $urandom_range(0, 99) < dirty_percent) begin
      a.dirty  = 1'b1;
      a.poison = ($urandom_range(0, 99) < poison_percent);
    end else begin
      // A poison flag without data must not poison the owner
      a.poison = ($urandom_range(0, 99) < 10);
    end
    answers.push_back(a);
  endfunction

  function automatic pipe_op_t rsp_op(int slot, int host, bit dirty, bit poison, bit injected);
    pipe_op_t op;
    op          = bubble;
    op.typ      = OP_RSP;
    op.entry    = -1;
    op.read     = 1'b1;
    op.id       = {MediaW'(HOME_INDEX), BiSlotW'(slot)};
    op.host     = host;
    op.dirty    = dirty;
    op.poison   = poison;
    op.injected = injected;
    return op;
  endfunction

  // Queue an unexpected BIRSP
  function automatic void inject_unexpected();
    int slot;
    int host;
    for (int tries = 0; tries < 8; tries++) begin
      slot = $urandom_range(0, BiSlots - 1);
      host = $urandom_range(0, NUM_HOSTS - 1);
      if (!rsp_expected(slot, host)) begin
        if (slots[slot].state == SLOT_RUNNING) begin
          cov_unexpected_target++;
        end else begin
          cov_unexpected_free++;
        end
        rsp_queue.push_back(rsp_op(slot, host, 1'($urandom_range(0, 1)), 1'b0, 1'b1));
        return;
      end
    end
  endfunction

  task automatic settle();
    #1;
  endtask

  // One pipeline cycle
  task automatic step();
    bit       stall_expected;
    bit       stall_seen;
    int       p1_set;
    bit       wake_slot_now;
    bit       wake_way_now;
    bit       turn;
    sf_op_t   op;
    sf_result_t res_model;
    sf_result_t res_seen;
    int       way_used;
    bit       p2_rsp;
    int       p2_slot;
    bit       p2_before;
    bit       p2_data_exp;
    int       p2_wbuf_exp;

    wake_slot_now = 1'b0;
    wake_way_now  = 1'b0;

    // Drive ready flags
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      xbar_home_bireq_ready[h] = ($urandom_range(0, 99) < ready_percent);
    end
    trk_bi_evict_free_valid = 1'b0;
    trk_bi_evict_free_slot  = '0;
    trk_bi_data_free_valid  = 1'b0;
    trk_bi_data_free_slot   = '0;
    if (data_free_queue.size() > 0 && data_free_at[0] <= cycle) begin
      trk_bi_data_free_valid = 1'b1;
      trk_bi_data_free_slot  = SlotW'(data_free_queue.pop_front());
      void'(data_free_at.pop_front());
    end
    if (evict_free_queue.size() > 0) begin
      int s;
      s                       = evict_free_queue.pop_front();
      trk_bi_evict_free_valid = 1'b1;
      trk_bi_evict_free_slot  = SlotW'(s);
    end

    // Drive P0, P1 and P3 inputs
    arb_bi_rsp_id_p0 = (stage_p0.typ == OP_RSP) ? stage_p0.id : '0;
    pipe_sf_read_p1  = (stage_p1.typ != OP_NONE) && stage_p1.read;
    pipe_sf_line_p1  = stage_p1.line;
    pipe_sf_turn_p3        = 1'b0;
    pipe_sf_op_p3          = '0;
    pipe_bi_entry_p3       = '0;
    pipe_bi_turn_p3        = 1'b0;
    pipe_bi_rsp_valid_p3   = 1'b0;
    pipe_bi_rsp_valid_p2   = (stage_p2.typ == OP_RSP);
    pipe_bi_rsp_id_p2      = (stage_p2.typ == OP_RSP) ? stage_p2.id : '0;
    pipe_bi_rsp_host_p2    = (stage_p2.typ == OP_RSP) ? HostW'(stage_p2.host) : '0;
    pipe_bi_rsp_line_p2    = (stage_p2.typ == OP_RSP) ? stage_p2.line : '0;
    pipe_bi_slot_p3        = '0;
    pipe_bi_rsp_id_p3      = '0;
    pipe_bi_rsp_host_p3    = '0;
    pipe_bi_rsp_dirty_p3   = 1'b0;
    pipe_bi_rsp_poison_p3  = 1'b0;
    pipe_bi_evict_valid_p3 = 1'b0;
    pipe_bi_evict_line_p3  = '0;
    pipe_bi_evict_hand_line_p3  = '0;
    pipe_bi_evict_hand_entry_p3 = '0;
    pipe_bi_launch_valid_p3 = 1'b0;
    pipe_bi_launch_p3       = '0;
    pipe_bi_wait_valid_p3   = 1'b0;
    pipe_bi_wait_way_p3     = 1'b0;

    turn = 1'b0;
    if (stage_p3.typ == OP_REQ) begin
      int e;
      e = stage_p3.entry;
      turn = is_head(e);
      pipe_bi_entry_p3 = ENTRY_W'(e);
      pipe_bi_turn_p3  = turn;
      if (ents[e].kind == SF_EVICT) begin
        pipe_bi_slot_p3 = SlotW'(ents[e].slot);
      end
    end else if (stage_p3.typ == OP_RSP) begin
      pipe_bi_rsp_valid_p3  = 1'b1;
      pipe_bi_rsp_id_p3     = stage_p3.id;
      pipe_bi_slot_p3       = SlotW'(stage_p3.id[BiSlotW-1:0]);
      pipe_bi_rsp_host_p3   = HostW'(stage_p3.host);
      pipe_bi_rsp_dirty_p3  = stage_p3.dirty;
      pipe_bi_rsp_poison_p3 = stage_p3.poison;
    end
    settle();

    // Wakes in queue order
    if (bi_trk_wake_valid) begin
      int e;
      e = int'(bi_trk_wake_entry);
      if (slot_queue.size() > 0 && slot_queue[0] == e) begin
        if (free_count(1'b0) - held_count(1'b0) <= 0) begin
          fail($sformatf("wake of entry %0d for a request slot while none is free", e));
        end
        void'(slot_queue.pop_front());
        held_slot[e]  = 1'b1;
        wake_slot_now = 1'b1;
        cov_wake_slot++;
      end else if (way_queue.size() > 0 && way_queue[0] == e) begin
        if (free_count(1'b1) - held_count(1'b1) <= 0) begin
          fail($sformatf("wake of entry %0d for an eviction entry while none is free", e));
        end
        void'(way_queue.pop_front());
        if (debug) $display("DEBUG [%0d] wake way %0d, free %0d held %0d", cycle, e, free_count(1'b1), held_count(1'b1));
        held_evict[e] = 1'b1;
        wake_way_now  = 1'b1;
        cov_wake_way++;
      end else begin
        fail($sformatf("wake of entry %0d, which is not at the head of a wait queue", e));
      end
      if (ents[e].state == ENT_QUEUED) begin
        ents[e].state = ENT_PIPE;
        ents[e].woken = 1'b1;
        replay_queue.push_back(e);
      end
    end

    // BI phase completions
    if (bi_trk_done_valid != done_next.valid) begin
      fail($sformatf("done valid %0b, expected %0b", bi_trk_done_valid, done_next.valid));
    end else if (done_next.valid) begin
      if (int'(bi_trk_done_entry) != done_next.entry || bi_trk_done_dirty != done_next.dirty ||
          bi_trk_done_poison != done_next.poison || bi_trk_done_evict != done_next.evict ||
          int'(bi_trk_done_slot) != done_next.slot ||
          (done_next.evict && int'(bi_trk_done_hand_entry) != done_next.hand_entry)) begin
        fail($sformatf(
             "done entry %0d slot %0d dirty %0b poison %0b evict %0b hand %0d, expected %0d %0d %0b %0b %0b %0d",
             bi_trk_done_entry, bi_trk_done_slot, bi_trk_done_dirty, bi_trk_done_poison,
             bi_trk_done_evict, bi_trk_done_hand_entry, done_next.entry, done_next.slot,
             done_next.dirty, done_next.poison, done_next.evict, done_next.hand_entry));
      end
      if (done_next.dirty) cov_done_dirty++;
      if (done_next.dirty && done_next.evict) cov_done_dirty_evict++;
      if (done_next.poison) cov_done_poison++;
      if (done_next.evict) begin
        int x;
        x = done_next.entry;
        schedule_release(x, 1 + $urandom_range(0, done_next.dirty ? 24 : 4));
        if (ents[done_next.hand_entry].state == ENT_PARKED) begin
          ents[done_next.hand_entry].state  = ENT_PIPE;
          ents[done_next.hand_entry].handed = 1'b1;
          replay_queue.push_back(done_next.hand_entry);
          cov_handover_rsp++;
        end else begin
          fail($sformatf("eviction handed its way to entry %0d, which is not parked",
                         done_next.hand_entry));
        end
      end else begin
        schedule_release(done_next.entry, $urandom_range(0, release_delay_max));
      end
    end
    done_slot_now = (done_next.valid && !done_next.evict) ? done_next.slot : -1;
    done_next.valid = 1'b0;

    // BIREQ toward the hosts
    if (home_xbar_bireq_valid) begin
      int s;
      int h;
      s = int'(home_xbar_bireq.id[BiSlotW-1:0]);
      h = int'(home_xbar_bireq.host);
      cov_bireq++;
      if (h >= int'(NUM_HOSTS) || !xbar_home_bireq_ready[h]) begin
        fail($sformatf("BIREQ to host %0d without its ready flag", h));
      end else if (int'(home_xbar_bireq.id[BiIdW-1:BiSlotW]) != int'(HOME_INDEX) ||
                   int'(home_xbar_bireq.home) != int'(HOME_INDEX)) begin
        fail($sformatf("BIREQ id 'h%0h home %0d, expected home %0d", home_xbar_bireq.id,
                       home_xbar_bireq.home, HOME_INDEX));
      end else if (s < int'(BiSlots) && ghost_unsent[s][h] &&
                   !(slots[s].state == SLOT_RUNNING && slots[s].unsent[h])) begin
        ghost_unsent[s][h] = 1'b0;
      end else if (s >= int'(BiSlots) || slots[s].state != SLOT_RUNNING || !slots[s].unsent[h]) begin
        fail($sformatf("BIREQ slot %0d host %0d is not owed", s, h));
      end else if (line_t'(home_xbar_bireq.line) != slots[s].line) begin
        fail($sformatf("BIREQ slot %0d line 'h%0h, expected 'h%0h", s, home_xbar_bireq.line,
                       slots[s].line));
      end else begin
        slots[s].unsent[h] = 1'b0;
        host_answer(h, s);
      end
      last_bireq_cycle = cycle;
    end else begin
      bit owed;
      owed = 1'b0;
      for (int s = 0; s < int'(BiSlots); s++) begin
        if (slots[s].state == SLOT_RUNNING && slots[s].unsent != '0) owed = 1'b1;
      end
      if (owed && cycle - last_bireq_cycle > longint'(BireqLimit)) begin
        fail($sformatf("no BIREQ for %0d cycles while BIs are owed", BireqLimit));
        last_bireq_cycle = cycle;
      end
      if (!owed) last_bireq_cycle = cycle;
    end

    // BIRSP owner lookup
    p2_rsp      = (stage_p2.typ == OP_RSP);
    p2_slot     = int'(stage_p2.id[BiSlotW-1:0]);
    p2_before   = p2_rsp && rsp_matches(p2_slot, stage_p2.host, stage_p2.line);
    p2_data_exp = 1'b0;
    p2_wbuf_exp = 0;
    if (p2_before) begin
      p2_data_exp = slots[p2_slot].merge ||
          (slots[p2_slot].owner_kind != SF_WR && slots[p2_slot].owner_kind != SF_ZERO);
      p2_wbuf_exp = slots[p2_slot].merge ? int'(BUF_BASE) + p2_slot : slots[p2_slot].owner;
    end

    // P3 decision
    if (stage_p3.typ == OP_REQ) begin
      int e;
      bit exp_slot_ok;
      bit exp_evict_ok;
      e   = stage_p3.entry;
      op  = '0;
      op.kind = ents[e].kind;
      op.host = HostW'(ents[e].host);
      op.hand_line = LocalLineW'(ents[e].hand_line);
      if (ents[e].kind == SF_EVICT) begin
        op.hand_line = LocalLineW'(bi_pipe_hand_line_p3);
        if (bi_pipe_hand_line_p3 != ents[e].hand_line ||
            int'(bi_pipe_hand_entry_p3) != ents[e].hand_entry) begin
          fail($sformatf("eviction record of slot %0d: hand line 'h%0h entry %0d, expected 'h%0h %0d",
                         ents[e].slot, bi_pipe_hand_line_p3, bi_pipe_hand_entry_p3,
                         ents[e].hand_line, ents[e].hand_entry));
        end
      end
      op.bi_ok = bi_pipe_slot_ok_p3;
      op.evict_ok = bi_pipe_evict_ok_p3;

      // Slot and eviction room
      exp_slot_ok  = held_slot[e] ||
          (slot_queue.size() == 0 && free_count(1'b0) - held_count(1'b0) > 0);
      exp_evict_ok = held_evict[e] ||
          (way_queue.size() == 0 && free_count(1'b1) - held_count(1'b1) > 0);
      if (ents[e].kind != SF_EVICT) begin
        if (bi_pipe_slot_ok_p3 != exp_slot_ok && !(wake_slot_now && !held_slot[e])) begin
          fail($sformatf("slot_ok %0b for entry %0d, expected %0b (%0d free, %0d held, %0d queued)",
                         bi_pipe_slot_ok_p3, e, exp_slot_ok, free_count(1'b0),
                         held_count(1'b0), slot_queue.size()));
        end
        if (bi_pipe_evict_ok_p3 != exp_evict_ok && !(wake_way_now && !held_evict[e])) begin
          fail($sformatf(
               "evict_ok %0b for entry %0d, expected %0b (%0d free, %0d held, %0d queued)",
               bi_pipe_evict_ok_p3, e, exp_evict_ok, free_count(1'b1), held_count(1'b1),
               way_queue.size()));
        end
      end
      pipe_sf_op_p3   = op;
      pipe_sf_turn_p3 = turn;
      settle();

      if (!turn) begin
        cov_no_turn++;
        ents[e].state = ENT_BLOCKED;
        // The head may have gone while this op was in the pipeline
        released_lines.push_back(ents[e].line);
      end else begin
        if (ents[e].kind != SF_EVICT && find_way(ents[e].line) >= 0 &&
            model_way[set_of(ents[e].line)][find_way(ents[e].line)].busy) begin
          fail($sformatf("entry %0d takes its turn while the model has its line busy", e));
        end
        turns_taken++;
        res_model = model_decide(ents[e].line, op, 1'b1, way_used);
        res_seen  = sf_pipe_result_p3;
        stage_p3.changed = writes_set(ents[e].kind, res_model);
        stage_p3.note = $sformatf("%s tracked %0b bi %0b owner %0b park %0b wait %0b evict %0b",
                                  ents[e].kind.name(), res_model.tracked, res_model.bi,
                                  res_model.owner, res_model.park, res_model.slot_wait,
                                  res_model.evict);
        check_result(res_seen, res_model, $sformatf(
                     "%s host %0d line 'h%0h entry %0d", kind_name(ents[e].kind), ents[e].host,
                     ents[e].line, e));
        if (debug && held_evict[e]) $display("DEBUG [%0d] held entry %0d turn %s", cycle, e, stage_p3.note);
        if (held_slot[e]) held_slot[e] = 1'b0;
        if (held_evict[e]) held_evict[e] = 1'b0;
        if (ents[e].handed) begin
          if (res_model.park || !res_model.tracked) begin
            fail($sformatf("entry %0d finds no way after its way was handed over", e));
          end else begin
            cov_replay_served++;
            if (cycle - ents[e].park_cycle > park_longest) begin
              park_longest = cycle - ents[e].park_cycle;
            end
            if (turns_taken - ents[e].park_turns > park_most_turns) begin
              park_most_turns = turns_taken - ents[e].park_turns;
            end
          end
        end
        ents[e].handed = 1'b0;
        ents[e].woken  = 1'b0;

        // Act on the model's decision
        if (res_model.bi) begin
          int s;

          // Launch slot BIs
          if (ents[e].kind == SF_EVICT) begin
            s = ents[e].slot;
          end else begin
            s = int'(bi_pipe_free_slot_p3);
            if (s >= int'(BiReqSlots) || slots[s].state != SLOT_FREE) begin
              fail($sformatf("free slot %0d for entry %0d is not a free request slot", s, e));
            end
          end
          if (s == done_slot_now) cov_slot_reuse++;

          pipe_bi_launch_valid_p3      = 1'b1;
          pipe_bi_launch_p3.slot       = SlotW'(s);
          pipe_bi_launch_p3.line       = LocalLineW'(ents[e].line);
          pipe_bi_launch_p3.targets    = res_model.targets;
          pipe_bi_launch_p3.owner      = TrackerIndexW'(e);
          pipe_bi_launch_p3.owner_kind = ents[e].kind;
          pipe_bi_launch_p3.owner_host = HostW'(ents[e].host);
          pipe_bi_launch_p3.merge      = ents[e].merge;

          slots[s].state      = SLOT_RUNNING;
          ghost_unsent[s]     = '0;
          slots[s].line       = ents[e].line;
          slots[s].pending    = res_model.targets;
          slots[s].unsent     = res_model.targets;
          slots[s].owner      = e;
          slots[s].owner_kind = ents[e].kind;
          slots[s].owner_host = ents[e].host;
          slots[s].merge      = ents[e].merge;
          slots[s].dirty      = 1'b0;
          slots[s].poison     = 1'b0;
          slots[s].dirty_ok   = '0;

          // Only an exclusive holder may answer dirty
          if (model_way[set_of(ents[e].line)][way_used].excl) begin
            slots[s].dirty_ok = res_model.targets;
          end

          ents[e].state = ENT_BI;
          cov_bi_launch++;
          if (busy_ways(set_of(ents[e].line)) > cov_max_busy_ways) begin
            cov_max_busy_ways = busy_ways(set_of(ents[e].line));
          end
        end else if (res_model.evict) begin
          int s;
          int x;

          // Reserve an eviction
          s = int'(bi_pipe_evict_slot_p3);
          if (s < int'(BiReqSlots) || s >= int'(BiSlots) || slots[s].state != SLOT_FREE) begin
            fail($sformatf("eviction slot %0d for entry %0d is not a free eviction slot", s, e));
            s = BiReqSlots;
          end

          pipe_bi_evict_valid_p3      = 1'b1;
          pipe_bi_evict_line_p3       = line_t'(res_model.victim_line);
          pipe_bi_evict_hand_line_p3  = ents[e].line;
          pipe_bi_evict_hand_entry_p3 = ENTRY_W'(e);

          slots[s].state      = SLOT_RESERVED;
          slots[s].line       = line_t'(res_model.victim_line);
          slots[s].hand_line  = ents[e].line;
          slots[s].hand_entry = e;

          x = EvictBase + s - BiReqSlots;
          if (ents[x].state != ENT_FREE) begin
            fail($sformatf("eviction entry %0d of slot %0d is still busy", x, s));
          end
          ents[x]            = blank_entry();
          ents[x].state      = ENT_PIPE;
          ents[x].kind       = SF_EVICT;
          ents[x].slot       = s;
          ents[x].hand_line  = ents[e].line;
          ents[x].hand_entry = e;
          link_entry(x, line_t'(res_model.victim_line));
          replay_queue.push_back(x);

          ents[e].state      = ENT_PARKED;
          ents[e].got_evict  = 1'b1;
          ents[e].park_cycle = cycle;
          ents[e].park_turns = turns_taken;

          cov_evict++;
          if (busy_ways(set_of(ents[e].line)) > 0) cov_evict_busy_set++;
          if (model_way[set_of(ents[e].line)][way_used].busy) cov_victim_busy++;
        end else if (res_model.park || res_model.slot_wait) begin
          // Queue for a way or slot
          pipe_bi_wait_valid_p3 = 1'b1;
          pipe_bi_wait_way_p3   = res_model.park;
          ents[e].state         = ENT_QUEUED;
          ents[e].wait_way      = res_model.park;
          if (res_model.park) begin
            way_queue.push_back(e);
            cov_park_way_queue++;
          end else begin
            slot_queue.push_back(e);
            cov_slot_wait++;
          end
        end else if (res_model.handover) begin
          int p;

          // Hand over the way
          p = ents[e].hand_entry;
          cov_handover_turn++;
          slots[ents[e].slot].state = SLOT_FREEING;
          schedule_release(e, 1 + $urandom_range(0, 4));
          if (ents[p].state == ENT_PARKED) begin
            ents[p].state  = ENT_PIPE;
            ents[p].handed = 1'b1;
            replay_queue.push_back(p);
          end else begin
            fail($sformatf("eviction %0d hands its way to entry %0d, which is not parked", e, p));
          end
        end else begin
          // Release a turn without BI
          if (ents[e].kind == SF_WB) begin
            if (res_model.owner) begin
              cov_wb_owner++;
            end else begin
              cov_wb_stale++;
            end
          end
          if (way_used >= 0 && !res_model.tracked && free_way(set_of(ents[e].line)) < 0) begin
            cov_full_set_alloc++;
          end
          schedule_release(e, $urandom_range(0, release_delay_max));
        end
      end
    end else if (stage_p3.typ == OP_RSP) begin
      int  s;
      int  h;
      bit  exp_expected;
      bit  exp_last;

      // Check the answer flag
      s = int'(stage_p3.id[BiSlotW-1:0]);
      h = stage_p3.host;
      exp_expected = stage_p3.ok && rsp_matches(s, h, stage_p3.line);
      if (rsp_expected(s, h) && slots[s].line != stage_p3.line) begin
        cov_stale_line++;
      end
      if (bi_pipe_rsp_expected_p3 != exp_expected) begin
        fail($sformatf("BIRSP slot %0d host %0d: expected flag %0b, model %0b", s, h,
                       bi_pipe_rsp_expected_p3, exp_expected));
      end
      if (!exp_expected) begin
        cov_unexpected++;
      end

      if (exp_expected) begin
        // Check the slot owner
        exp_last = (slots[s].pending == host_bit(h));
        if (bi_pipe_rsp_last_p3 != exp_last || bi_pipe_rsp_owner_kind_p3 != slots[s].owner_kind ||
            int'(bi_pipe_rsp_owner_host_p3) != slots[s].owner_host ||
            int'(bi_pipe_rsp_owner_p3) != slots[s].owner ||
            (slots[s].owner_kind == SF_EVICT && bi_pipe_hand_line_p3 != slots[s].hand_line)) begin
          fail($sformatf(
               "BIRSP slot %0d host %0d: last %0b owner %s/%0d/%0d hand 'h%0h, expected %0b %s/%0d/%0d 'h%0h",
               s, h, bi_pipe_rsp_last_p3, bi_pipe_rsp_owner_kind_p3.name(),
               bi_pipe_rsp_owner_host_p3, bi_pipe_rsp_owner_p3, bi_pipe_hand_line_p3,
               exp_last, slots[s].owner_kind.name(), slots[s].owner_host, slots[s].owner,
               slots[s].hand_line));
        end

        // Snoop-filter turn of the answer
        op            = '0;
        op.kind       = SF_BIRSP;
        op.host       = HostW'(h);
        op.owner_kind = bi_pipe_rsp_owner_kind_p3;
        op.owner_host = bi_pipe_rsp_owner_host_p3;
        op.last       = bi_pipe_rsp_last_p3;
        op.hand_line  = LocalLineW'(bi_pipe_hand_line_p3);
        pipe_sf_op_p3   = op;
        pipe_sf_turn_p3 = 1'b1;
        settle();

        op.owner_kind = slots[s].owner_kind;
        op.owner_host = HostW'(slots[s].owner_host);
        op.last       = exp_last;
        op.hand_line  = LocalLineW'(slots[s].hand_line);
        // The filter decides on the set read with the line looked up at P0
        res_model = model_decide(stage_p3.line, op, 1'b1, way_used);
        res_seen  = sf_pipe_result_p3;
        stage_p3.changed = model_changed;
        check_result(res_seen, res_model, $sformatf("BIRSP slot %0d host %0d line 'h%0h", s, h,
                                                    stage_p3.line));

        // An answer ahead of its BIREQ leaves that BIREQ to be sent
        ghost_unsent[s] |= slots[s].unsent & host_bit(h);
        slots[s].pending[h] = 1'b0;
        slots[s].unsent[h]  = 1'b0;
        if (stage_p3.dirty) begin
          slots[s].dirty = 1'b1;
          if (stage_p3.poison) slots[s].poison = 1'b1;
          if (wb_outstanding(h, slots[s].line)) cov_wb_crossing++;
        end

        // Close on the last answer
        if (exp_last) begin
          done_next = '{
              valid: 1'b1,
              entry: slots[s].owner,
              dirty: slots[s].dirty,
              poison: slots[s].poison,
              evict: (slots[s].owner_kind == SF_EVICT),
              hand_entry: slots[s].hand_entry,
              slot: s
          };
          if (slots[s].owner_kind == SF_EVICT) begin
            slots[s].state = SLOT_FREEING;
          end else if (slots[s].merge && slots[s].dirty) begin
            // The partial write's first media write holds the slot
            slots[s].state = SLOT_DATA;
            data_free_queue.push_back(s);
            data_free_at.push_back(cycle + 2 + longint'($urandom_range(0, 20)));
            cov_merge_dirty++;
          end else begin
            slots[s].state = SLOT_FREE;
          end
        end
        if (stage_p4.typ != OP_NONE && stage_p4.write) cov_rsp_beside_write++;
      end else begin
        pipe_sf_op_p3   = '0;
        pipe_sf_turn_p3 = 1'b0;
      end
    end
    settle();

    // The answer at P3 may have cleared the host or the slot of the BIRSP in
    // P2, and a slot launched at P3 in this cycle takes no answer from P2
    if (p2_rsp) begin
      bit p2_exp;
      p2_exp = p2_before && rsp_matches(p2_slot, stage_p2.host, stage_p2.line);
      stage_p2.ok = p2_exp;
      if (bi_pipe_rsp_data_p2 != (p2_exp && p2_data_exp) ||
          (p2_exp && p2_data_exp && int'(bi_pipe_rsp_wbuf_p2) != p2_wbuf_exp)) begin
        fail($sformatf("BIRSP slot %0d host %0d at P2: data %0b buffer %0d, expected %0b %0d",
                       p2_slot, stage_p2.host, bi_pipe_rsp_data_p2, bi_pipe_rsp_wbuf_p2,
                       p2_exp && p2_data_exp, p2_wbuf_exp));
      end
    end

    // Liveness of the wait queues
    // The engine holds one unit per queue at a time, so only an idle queue must wake its head
    slot_ready_cycles = (slot_queue.size() > 0 && free_count(1'b0) > 0 && held_count(1'b0) == 0) ?
        slot_ready_cycles + 1 : 0;
    way_ready_cycles = (way_queue.size() > 0 && free_count(1'b1) > 0 && held_count(1'b1) == 0) ?
        way_ready_cycles + 1 : 0;
    if (slot_ready_cycles > WakeLimit || way_ready_cycles > WakeLimit) begin
      string held;
      held = "";
      for (int e = 0; e < int'(Entries); e++) begin
        if (held_slot[e] || held_evict[e]) held = {held, $sformatf(" %0d(%s)", e, ents[e].state.name())};
      end
      fail($sformatf(
           "a queued entry is not woken while its resource is free: slot queue %p (%0d free), way queue %p (%0d free), held%s",
           slot_queue, free_count(1'b0), way_queue, free_count(1'b1), held));
      slot_ready_cycles = 0;
      way_ready_cycles  = 0;
    end

    // P1 stall
    stall_seen = sf_pipe_stall_p1;
    if (pipe_sf_read_p1) begin
      p1_set = set_of(stage_p1.line);
      stall_expected = !sf_pipe_ready ||
          (stage_p2.typ != OP_NONE && stage_p2.read && set_of(stage_p2.line) == p1_set) ||
          (stage_p3.typ != OP_NONE && stage_p3.read && set_of(stage_p3.line) == p1_set) ||
          (stage_p4.typ != OP_NONE && stage_p4.write && set_of(stage_p4.line) == p1_set);
      if (sf_pipe_ready && stall_seen != stall_expected) begin
        fail($sformatf(
             "P1 stall %0b for %s line 'h%0h, expected %0b (P2 %s 'h%0h, P3 %s 'h%0h, P4 %s 'h%0h write %0b %s)",
             stall_seen, stage_p1.typ.name(), stage_p1.line, stall_expected, stage_p2.typ.name(),
             stage_p2.line, stage_p3.typ.name(), stage_p3.line, stage_p4.typ.name(),
             stage_p4.line, stage_p4.write, stage_p4.note));
      end else if (!sf_pipe_ready && !stall_seen) begin
        fail("P1 read not stalled during the reset walk");
      end
      if (sf_pipe_ready && stall_expected) begin
        bit by_p4;
        by_p4 = stage_p4.typ != OP_NONE && stage_p4.write && set_of(stage_p4.line) == p1_set;
        if (stage_p1.typ == OP_RSP) begin
          if (by_p4) cov_rsp_stall_p4++;
          else cov_rsp_stall_p23++;
        end else if (by_p4) begin
          cov_req_stall_p4++;
        end
        if (stage_p3.typ != OP_NONE && stage_p3.read && set_of(stage_p3.line) == p1_set &&
            !pipe_sf_turn_p3) begin
          cov_stall_not_turn++;
        end
      end
    end else begin
      stall_seen = 1'b0;
    end

    // Frees take effect after this cycle
    if (trk_bi_data_free_valid) begin
      int s;
      s = int'(trk_bi_data_free_slot);
      if (slots[s].state != SLOT_DATA) begin
        fail($sformatf("testbench frees the data of slot %0d in state %s", s, slots[s].state.name()));
      end
      slots[s].state = SLOT_FREE;
    end
    if (trk_bi_evict_free_valid) begin
      int s;
      s = int'(trk_bi_evict_free_slot);
      if (slots[s].state != SLOT_FREEING) begin
        fail($sformatf("testbench frees eviction slot %0d in state %s", s, slots[s].state.name()));
      end
      slots[s].state = SLOT_FREE;
    end

    // Advance the pipeline
    stage_p3.write = pipe_sf_turn_p3 && stage_p3.changed;
    stage_p4 = stage_p3;
    stage_p3 = stage_p2;
    if (stage_p1.typ != OP_NONE && stage_p1.read && stall_seen) begin
      stage_p2 = bubble;
    end else begin
      stage_p2 = stage_p1;
      if (stage_p0.typ == OP_RSP) begin
        stage_p0.line = bi_arb_rsp_line_p0;
      end
      stage_p1 = stage_p0;
      stage_p0 = next_p0();
    end

    // Releases and host answers due
    for (int e = 0; e < int'(Entries); e++) begin
      if (ents[e].state == ENT_RELEASE && ents[e].release_at <= cycle) begin
        ents[e].state  = ENT_FREE;
        ents[e].linked = 1'b0;
        released_lines.push_back(ents[e].line);
        if (ents[e].kind == SF_EVICT) begin
          evict_free_queue.push_back(ents[e].slot);
        end
      end
    end

    // Only a release can make a blocked entry the head of its line
    while (released_lines.size() > 0) begin
      line_t line;
      line = released_lines.pop_front();
      for (int e = 0; e < int'(Entries); e++) begin
        if (ents[e].state == ENT_BLOCKED && ents[e].line == line && is_head(e)) begin
          ents[e].state = ENT_PIPE;
          replay_queue.push_back(e);
        end
      end
    end
    for (int i = 0; i < answers.size(); i++) begin
      if (answers[i].due <= cycle && !host_hold[answers[i].host]) begin
        rsp_queue.push_back(rsp_op(answers[i].slot, answers[i].host, answers[i].dirty,
                                   answers[i].poison, 1'b0));
        answers.delete(i);
        break;
      end
    end
    if (unexpected_percent > 0 && $urandom_range(0, 999) < unexpected_percent) begin
      inject_unexpected();
    end
  endtask

  // Turn writes at P4
  function automatic bit writes_set(sf_kind_e kind, sf_result_t res);
    if (res.slot_wait || (res.park && !res.evict)) begin
      return 1'b0;
    end
    if (kind == SF_WB && !res.owner) begin
      return 1'b0;
    end
    if (!res.tracked && (kind == SF_RD_NC || kind == SF_WR || kind == SF_ZERO)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Compare decision fields
  function automatic void check_result(sf_result_t seen, sf_result_t model, string what);
    bit bad;
    bad = seen.tracked != model.tracked || seen.bi != model.bi || seen.owner != model.owner ||
        seen.park != model.park || seen.slot_wait != model.slot_wait ||
        seen.evict != model.evict || seen.handover != model.handover ||
        (model.bi && seen.targets != model.targets) ||
        (model.evict && seen.victim_line != model.victim_line);
    if (bad) begin
      fail($sformatf(
           "%s: result tracked %0b bi %0b targets 'h%0h owner %0b park %0b slot_wait %0b evict %0b victim 'h%0h handover %0b; model %0b %0b 'h%0h %0b %0b %0b %0b 'h%0h %0b",
           what, seen.tracked, seen.bi, seen.targets, seen.owner, seen.park, seen.slot_wait,
           seen.evict, seen.victim_line, seen.handover, model.tracked, model.bi, model.targets,
           model.owner, model.park, model.slot_wait, model.evict, model.victim_line,
           model.handover));
    end
  endfunction

  // Driver process
  bit running;
  initial begin
    running = 1'b0;
    wait (running);
    forever begin
      @(negedge clk);
      step();
    end
  end

  // Test tasks
  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit quiet();
    if (stage_p0.typ == OP_REQ || stage_p0.typ == OP_RSP || stage_p1.typ == OP_REQ ||
        stage_p1.typ == OP_RSP || stage_p2.typ == OP_REQ || stage_p2.typ == OP_RSP ||
        stage_p3.typ == OP_REQ || stage_p3.typ == OP_RSP || stage_p4.typ == OP_REQ ||
        stage_p4.typ == OP_RSP) begin
      return 1'b0;
    end
    if (rsp_queue.size() > 0 || replay_queue.size() > 0 || new_queue.size() > 0 ||
        answers.size() > 0 || evict_free_queue.size() > 0 || data_free_queue.size() > 0 ||
        done_next.valid) begin
      return 1'b0;
    end
    for (int s = 0; s < int'(BiSlots); s++) begin
      if (slots[s].state != SLOT_FREE) return 1'b0;
    end
    return busy_entries() == 0 && slot_queue.size() == 0 && way_queue.size() == 0;
  endfunction

  task automatic drain(string what);
    int waited;
    waited = 0;
    for (int h = 0; h < int'(MaxHosts); h++) host_hold[h] = 1'b0;
    while (!quiet()) begin
      idle(1);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("%s: did not drain (%0d entries busy, %0d answers, %0d queued)", what,
                       busy_entries(), answers.size(), slot_queue.size() + way_queue.size()));
        return;
      end
    end
    idle(4);
    $display("[%0d] %s: drained", cycle, what);
  endtask

  function automatic line_t line_in(int set, int tag);
    return line_t'((longint'(tag) << SetW) | longint'(set));
  endfunction

  // Issue one op
  task automatic issue(sf_kind_e kind, int host, line_t line);
    while (new_op(kind, host, line) < 0) idle(1);
  endtask

  task automatic issue_wait(sf_kind_e kind, int host, line_t line);
    issue(kind, host, line);
    while (new_queue.size() > 0) idle(1);
    idle(6);
  endtask

  function automatic bit line_tracked(line_t line);
    return find_way(line) >= 0;
  endfunction

  // Directed tests
  // Check that ready rises after one write per set
  task automatic test_reset();
    longint start;
    int     ready_at;
    $display("[%0d] directed: reset walk of %0d sets", cycle, SF_SETS);
    start    = cycle;
    ready_at = -1;
    stage_p1 = op_for_entry(0);
    stage_p1.typ = OP_PRIVATE;
    stage_p1.read = 1'b1;
    stage_p1.line = line_in(1, 1);
    while (!sf_pipe_ready && cycle - start < longint'(SF_SETS) + 64) begin
      @(negedge clk);
      pipe_sf_read_p1 = 1'b1;
      pipe_sf_line_p1 = stage_p1.line;
      settle();
      if (!sf_pipe_ready && !sf_pipe_stall_p1) begin
        fail("read not stalled during the reset walk");
      end
    end
    ready_at = int'(cycle - start);
    pipe_sf_read_p1 = 1'b0;
    stage_p1 = bubble;
    if (!sf_pipe_ready) begin
      fail($sformatf("sf_pipe_ready still low %0d cycles after reset", SF_SETS + 64));
    end else if (ready_at < int'(SF_SETS)) begin
      fail($sformatf("sf_pipe_ready rose after %0d cycles, before every set was written",
                     ready_at));
    end
    $display("[%0d] reset walk: ready after %0d cycles", cycle, ready_at);
  endtask

  // Same-set ops at each distance
  task automatic test_stall();
    line_t a;
    line_t b;
    $display("[%0d] directed: P1 stall at gaps 0 to 4", cycle);
    private_percent = 0;
    for (int gap = 0; gap <= 4; gap++) begin
      a = line_in(5, 1 + gap);
      b = line_in(5, 9 + gap);
      issue(SF_RD_S, 0, a);
      idle(gap);
      issue(SF_RD_S, 1, b);
      issue(SF_RD_S, 1, line_in(6, 3));
      drain($sformatf("stall gap %0d", gap));
    end
    private_percent = 10;
  endtask

  // Fill and evict one set
  task automatic test_full_set(int set);
    line_t lines[$];
    $display("[%0d] directed: full set %0d", cycle, set);
    for (int t = 0; t < int'(SfWays); t++) begin
      lines.push_back(line_in(set, 100 + t));
      issue(SF_RD_S, t % NUM_HOSTS, lines[t]);
    end
    drain("fill set");
    for (int t = 0; t < int'(SfWays); t++) begin
      if (!line_tracked(lines[t])) fail($sformatf("line 'h%0h not tracked after fill", lines[t]));
    end
    issue(SF_RD_E, 0, line_in(set, 200));
    issue(SF_RD_S, 1, line_in(set, 201));
    issue(SF_RD_S, 2 % NUM_HOSTS, lines[0]);
    drain("evict from a full set");
    if (!line_tracked(line_in(set, 200)) || !line_tracked(line_in(set, 201))) begin
      fail("evicting ops did not end with their lines tracked");
    end
  endtask

  // Busy ways: request BIs on eight ways, evictions on four, then queues
  task automatic test_busy_ways(int set);
    line_t lines[$];
    int    holder;
    int    other;
    $display("[%0d] directed: every way busy in set %0d", cycle, set);
    holder = 0;
    other  = (NUM_HOSTS > 1) ? 1 : 0;
    for (int t = 0; t < int'(SfWays); t++) begin
      lines.push_back(line_in(set, 300 + t));
      issue(SF_RD_E, holder, lines[t]);
    end
    drain("fill with exclusive lines");
    host_hold[holder] = 1'b1;

    // BIs and evictions
    for (int t = 0; t < int'(BiReqSlots); t++) begin
      issue((t % 2 == 0) ? SF_RD_E : SF_WR, other, lines[t]);
    end
    idle(40);
    for (int t = 0; t < int'(EvictEntries); t++) begin
      issue(SF_RD_S, other, line_in(set, 400 + t));
    end
    idle(60);
    if (busy_ways(set) != int'(BiSlots)) begin
      fail($sformatf("busy ways: %0d ways busy, expected one per BI slot", busy_ways(set)));
    end

    // Slot and entry waits
    issue(SF_WR, other, lines[BiSlots]);
    for (int t = 0; t < 2; t++) begin
      issue(SF_RD_S, other, line_in(set, 410 + t));
    end
    idle(100);
    $display("[%0d] busy ways: %0d of %0d ways busy, %0d in the slot queue, %0d in the way queue",
             cycle, busy_ways(set), SfWays, slot_queue.size(), way_queue.size());
    if (slot_queue.size() == 0 || way_queue.size() == 0) begin
      fail("busy ways: the slot and way queues were not both used");
    end
    host_hold[holder] = 1'b0;
    drain("every way busy");
  endtask

  // Writebacks
  task automatic test_writeback();
    line_t l;
    int    a;
    int    b;
    $display("[%0d] directed: writebacks", cycle);
    a = 0;
    b = (NUM_HOSTS > 1) ? 1 : 0;
    dirty_percent = 100;

    // Owner writeback
    l = line_in(9, 1);
    issue_wait(SF_RD_E, a, l);
    issue_wait(SF_WB, a, l);
    if (line_tracked(l)) fail("owner writeback left its line tracked");

    // Writeback crossing a BI
    l = line_in(9, 2);
    issue_wait(SF_RD_E, a, l);
    host_hold[a] = 1'b1;
    issue(SF_RD_E, b, l);
    idle(20);
    issue(SF_WB, a, l);
    idle(10);
    host_hold[a] = 1'b0;
    drain("crossing writeback");

    // Stale writeback
    issue_wait(SF_WB, a, line_in(9, 3));
    dirty_percent = 30;
  endtask

  // Dirty and poisoned answers
  task automatic test_dirty_poison();
    line_t l;
    $display("[%0d] directed: dirty and poisoned BIRSP", cycle);
    dirty_percent  = 100;
    poison_percent = 100;
    l = line_in(11, 1);
    issue_wait(SF_RD_E, 0, l);
    issue(SF_RD_S, NUM_HOSTS - 1, l);
    drain("poisoned dirty answer to RD S");
    poison_percent = 0;
    l = line_in(11, 2);
    issue_wait(SF_RD_E, NUM_HOSTS - 1, l);
    issue(SF_ZERO, 0, l);
    drain("dirty answer to a zero write");
    for (int round = 0; round < 2; round++) begin
      l = line_in(11, 4 + round);
      issue_wait(SF_RD_E, NUM_HOSTS - 1, l);
      poison_percent = 100 * round;
      while (new_partial(0, l) < 0) idle(1);
      drain("dirty answer under a partial write");
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      issue(SF_RD_S, h, line_in(11, 3));
    end
    drain("shared line");
    issue(SF_ZERO, 0, line_in(11, 3));
    drain("zero write to every sharer");
    if (line_tracked(line_in(11, 3))) fail("zero write left its line tracked");
    dirty_percent  = 30;
    poison_percent = 30;
  endtask

  // Answers that no slot expects: free slots, other hosts and repeats
  task automatic test_unexpected();
    line_t l;
    $display("[%0d] directed: unexpected BIRSP", cycle);
    for (int s = 0; s < int'(BiSlots); s++) begin
      rsp_queue.push_back(rsp_op(s, s % NUM_HOSTS, 1'(s % 2), 1'b0, 1'b1));
      cov_unexpected_free++;
    end
    drain("answers to free slots");
    if (NUM_HOSTS >= 3) begin
      l = line_in(13, 1);
      issue_wait(SF_RD_S, 0, l);
      issue_wait(SF_RD_S, 1, l);
      host_hold[0] = 1'b1;
      host_hold[1] = 1'b1;
      issue(SF_WR, 2, l);
      idle(30);
      for (int s = 0; s < int'(BiReqSlots); s++) begin
        if (slots[s].state == SLOT_RUNNING && slots[s].line == l) begin
          rsp_queue.push_back(rsp_op(s, 2, 1'b0, 1'b0, 1'b1));
          cov_unexpected_target++;
        end
      end
      idle(10);
      host_hold[0] = 1'b0;
      idle(30);
      // Repeat an answer
      for (int s = 0; s < int'(BiReqSlots); s++) begin
        if (slots[s].state == SLOT_RUNNING && slots[s].line == l) begin
          rsp_queue.push_back(rsp_op(s, 0, 1'b1, 1'b1, 1'b1));
          cov_unexpected_target++;
        end
      end
      idle(10);
      drain("unexpected answers to a running slot");
    end
  endtask

  // Late second answer
  task automatic test_second_answer();
    $display("[%0d] directed: second BIRSP racing the next launch of its slot", cycle);
    if (NUM_HOSTS >= 2) begin
      line_t first;
      line_t second;
      int    e;
      int    used;
      first  = line_in(13, 20);
      second = line_in(14, 20);
      issue_wait(SF_RD_E, 1, first);
      issue_wait(SF_RD_E, 1, second);
      issue(SF_RD_E, 0, first);
      drain("first BI phase");
      used = -1;
      for (int s = 0; s < int'(BiReqSlots); s++) begin
        if (slots[s].line == first && used < 0) used = s;
      end
      e = new_op(SF_RD_E, 0, second);
      while (!(stage_p0.typ == OP_REQ && stage_p0.entry == e)) idle(1);
      rsp_queue.push_back(rsp_op(used, 1, 1'b0, 1'b0, 1'b1));
      drain("second answer racing the next launch of its slot");
    end
  endtask

  // BIRSP behind same-set ops
  task automatic test_rsp_same_cycle();
    line_t l;
    $display("[%0d] directed: BIRSP next to a set write", cycle);
    for (int gap = 0; gap <= 4; gap++) begin
      l = line_in(15, 1);
      issue_wait(SF_RD_E, 0, l);
      host_hold[0] = 1'b1;
      issue_wait(SF_RD_E, NUM_HOSTS - 1, l);
      while (answers.size() == 0) idle(1);
      answers[0].due = 0;
      issue(SF_RD_S, NUM_HOSTS - 1, line_in(15, 2 + gap));
      idle(gap);
      host_hold[0] = 1'b0;
      drain($sformatf("BIRSP at gap %0d", gap));
    end
  endtask

  // Random traffic
  function automatic line_t random_line();
    if ($urandom_range(0, 9) == 0) begin
      return line_t'({$urandom(), $urandom()}) & line_t'((longint'(1) << 20) - 1);
    end
    return hot_lines[$urandom_range(0, hot_lines.size() - 1)];
  endfunction

  function automatic int owner_of(line_t line);
    int w;
    w = find_way(line);
    if (w >= 0 && model_way[set_of(line)][w].excl) begin
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        if (model_way[set_of(line)][w].sharers[h]) return h;
      end
    end
    return -1;
  endfunction

  task automatic test_random(int ops);
    int issued;
    $display("[%0d] random: %0d ops on %0d hot lines in %0d sets, %0d hosts", cycle, ops,
             hot_lines.size(), HOT_SETS, NUM_HOSTS);
    issued             = 0;
    unexpected_percent = 4;
    answer_delay_max   = 40;
    while (issued < ops) begin
      idle(1);

      // Slow hosts in the second half, so that BI slots run out
      answer_delay_max = (issued < ops / 2) ? 40 : 160;
      if (new_queue.size() < 4 && $urandom_range(0, 99) < 60) begin
        sf_kind_e kind;
        int       pick;
        int       host;
        line_t    line;
        pick = $urandom_range(0, 99);
        line = random_line();
        host = $urandom_range(0, NUM_HOSTS - 1);
        kind = (pick < 10) ? SF_RD_NC : (pick < 38) ? SF_RD_S : (pick < 60) ? SF_RD_E :
            (pick < 82) ? SF_WR : (pick < 96) ? SF_WB : SF_ZERO;
        if (kind == SF_WB && owner_of(line) >= 0 && $urandom_range(0, 3) != 0) begin
          host = owner_of(line);
        end
        if ((kind == SF_WR && $urandom_range(0, 1) == 0) ? new_partial(host, line) >= 0 :
            new_op(kind, host, line) >= 0) begin
          issued++;
          if (issued % 1000 == 0) begin
            $display("[%0d] random: %0d ops issued, %0d BIs launched, %0d evictions", cycle,
                     issued, cov_bi_launch, cov_evict);
          end
        end
      end
      // Bounded answer holds
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        if (host_hold[h] && cycle >= hold_until[h]) begin
          host_hold[h] = 1'b0;
        end
      end
      if ($urandom_range(0, 399) == 0) begin
        int h;
        h = $urandom_range(0, NUM_HOSTS - 1);
        if (!host_hold[h]) begin
          host_hold[h]  = 1'b1;
          hold_until[h] = cycle + longint'($urandom_range(50, 400));
        end
      end
    end
    unexpected_percent = 0;
    drain("random");
  endtask

  // Test sequence
  initial begin
    int seed;
    errors = 0;
    bubble = '{typ: OP_NONE, entry: -1, line: '0, read: 1'b0, write: 1'b0, id: '0, host: 0,
               dirty: 1'b0, poison: 1'b0, injected: 1'b0, changed: 1'b0, ok: 1'b0, note: ""};
    stage_p0 = bubble;
    stage_p1 = bubble;
    stage_p2 = bubble;
    stage_p3 = bubble;
    stage_p4 = bubble;
    done_next = '{valid: 1'b0, default: 0};
    next_seq = 1;
    for (int e = 0; e < int'(Entries); e++) begin
      ents[e]       = blank_entry();
      ents[e].state = ENT_FREE;
      held_slot[e]  = 1'b0;
      held_evict[e] = 1'b0;
    end
    for (int s = 0; s < int'(BiSlots); s++) begin
      slots[s]       = blank_slot();
      ghost_unsent[s] = '0;
      slots[s].state = SLOT_FREE;
    end
    for (int set = 0; set < int'(SF_SETS); set++) begin
      for (int w = 0; w < int'(SfWays); w++) begin
        model_way[set][w] = '{valid: 1'b0, line: '0, sharers: '0, excl: 1'b0, busy: 1'b0,
                              victim: 1'b0};
      end
    end
    for (int h = 0; h < int'(MaxHosts); h++) host_hold[h] = 1'b0;
    ready_percent      = 80;
    answer_delay_max   = 12;
    dirty_percent      = 30;
    poison_percent     = 30;
    unexpected_percent = 0;
    private_percent    = 10;
    release_delay_max  = 6;
    slot_ready_cycles  = 0;
    way_ready_cycles   = 0;
    last_bireq_cycle   = 0;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    debug = $test$plusargs("debug");

    // Hot lines in few sets
    for (int i = 0; i < int'(HOT_SETS); i++) begin
      hot_set_index[i] = (i * 7 + 3) % SF_SETS;
      for (int t = 0; t < int'(HOT_TAGS); t++) begin
        hot_lines.push_back(line_in(hot_set_index[i], 1000 + t * 3 + i));
      end
    end
    $display("tb_sf: %0d hosts, %0d sets, line %0d bits, %0d entries, home %0d, seed %0d",
             NUM_HOSTS, SF_SETS, LINE_W, Entries, HOME_INDEX, seed);

    pipe_sf_read_p1         = 1'b0;
    pipe_sf_line_p1         = '0;
    pipe_sf_turn_p3         = 1'b0;
    pipe_sf_op_p3           = '0;
    pipe_bi_entry_p3        = '0;
    pipe_bi_turn_p3         = 1'b0;
    pipe_bi_evict_valid_p3  = 1'b0;
    pipe_bi_evict_line_p3   = '0;
    pipe_bi_evict_hand_line_p3  = '0;
    pipe_bi_evict_hand_entry_p3 = '0;
    pipe_bi_launch_valid_p3 = 1'b0;
    pipe_bi_launch_p3       = '0;
    pipe_bi_wait_valid_p3   = 1'b0;
    pipe_bi_wait_way_p3     = 1'b0;
    xbar_home_bireq_ready   = '0;
    arb_bi_rsp_id_p0        = '0;
    pipe_bi_rsp_valid_p3    = 1'b0;
    pipe_bi_rsp_id_p3       = '0;
    pipe_bi_rsp_valid_p2    = 1'b0;
    pipe_bi_rsp_id_p2       = '0;
    pipe_bi_rsp_host_p2     = '0;
    pipe_bi_rsp_line_p2     = '0;
    pipe_bi_slot_p3         = '0;
    pipe_bi_rsp_host_p3     = '0;
    pipe_bi_rsp_dirty_p3    = 1'b0;
    pipe_bi_rsp_poison_p3   = 1'b0;
    trk_bi_evict_free_valid = 1'b0;
    trk_bi_evict_free_slot  = '0;
    trk_bi_data_free_valid  = 1'b0;
    trk_bi_data_free_slot   = '0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    test_reset();
    running = 1'b1;
    idle(2);

    test_stall();
    test_full_set(hot_set_index[0]);
    test_busy_ways(hot_set_index[HOT_SETS-1]);
    test_writeback();
    test_dirty_poison();
    test_unexpected();
    test_rsp_same_cycle();
    test_random(RANDOM_OPS);
    test_second_answer();

    // Testbench cases
    $display("coverage: evictions %0d (with busy ways in the set %0d, of a busy way %0d), way-queue parks %0d, slot waits %0d",
             cov_evict, cov_evict_busy_set, cov_victim_busy, cov_park_way_queue, cov_slot_wait);
    $display("coverage: wakes slot %0d way %0d, handovers at turn %0d at BIRSP %0d, served after handover %0d",
             cov_wake_slot, cov_wake_way, cov_handover_turn, cov_handover_rsp, cov_replay_served);
    $display("coverage: writebacks owner %0d stale %0d crossing %0d, done dirty %0d poisoned %0d",
             cov_wb_owner, cov_wb_stale, cov_wb_crossing, cov_done_dirty, cov_done_poison);
    $display("coverage: unexpected BIRSP %0d (free slot %0d, running slot %0d, slot running for another line %0d), most busy ways %0d",
             cov_unexpected, cov_unexpected_free, cov_unexpected_target, cov_stale_line,
             cov_max_busy_ways);
    $display("coverage: BIRSP stalled by P4 write %0d by P2/P3 %0d, request stalled by P4 %0d, BIRSP decided beside a P4 write %0d, no-turn %0d",
             cov_rsp_stall_p4, cov_rsp_stall_p23, cov_req_stall_p4, cov_rsp_beside_write,
             cov_no_turn);
    $display("coverage: allocations that filled a set %0d", cov_full_set_alloc);
    $display("coverage: dirty evictions %0d, dirty partial writes %0d, slot launched again in the cycle of its done %0d",
             cov_done_dirty_evict, cov_merge_dirty, cov_slot_reuse);
    $display("bound: a parked op with an eviction waited at most %0d cycles and %0d turns of other entries",
             park_longest, park_most_turns);
    if (cov_evict == 0 || cov_full_set_alloc == 0 || cov_park_way_queue == 0 || cov_slot_wait == 0 || cov_wake_slot == 0 ||
        cov_wake_way == 0 || cov_handover_rsp == 0 || cov_handover_turn == 0 ||
        cov_replay_served == 0 || cov_wb_owner == 0 || cov_wb_stale == 0 ||
        cov_wb_crossing == 0 || cov_done_dirty == 0 || cov_done_poison == 0 ||
        cov_done_dirty_evict == 0 || cov_merge_dirty == 0 ||
        cov_unexpected == 0 || cov_stale_line == 0 || cov_rsp_stall_p4 == 0 || cov_req_stall_p4 == 0 ||
        cov_rsp_beside_write == 0 || cov_no_turn == 0) begin
      fail("a required case was not reached");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
