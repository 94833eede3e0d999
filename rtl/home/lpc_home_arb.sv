// Home pipeline source arbiter

module lpc_home_arb
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 4,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 512,
  parameter  int unsigned LINE_W          = 32,
  parameter  bit          FEATURE_SF      = 1'b0,
  localparam int unsigned ReqEntries      = home_entries(TRACKER_ENTRIES, NUM_MEDIA),
  localparam int unsigned HomeEntries     = ReqEntries + (FEATURE_SF ? EvictEntries : 0),
  localparam int unsigned CountW          = $clog2(HomeEntries + 1),
  localparam int unsigned HostIndexW      = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1
) (
  input logic clk,
  input logic rst_n,

  // Host heads and full flags
  input  logic     [NUM_HOSTS-1:0] xbar_home_req_valid,
  input  dec_req_t [NUM_HOSTS-1:0] xbar_home_req,
  output logic     [NUM_HOSTS-1:0] home_xbar_req_pop,
  input  logic     [NUM_HOSTS-1:0] quota_arb_full,
  input  logic     [NUM_HOSTS-1:0] rquota_arb_full,
  input  logic                     quota_arb_bg_full,

  // BIRSP FIFO heads
  input  logic       [NUM_HOSTS-1:0] xbar_home_birsp_valid,
  input  birsp_msg_t [NUM_HOSTS-1:0] xbar_home_birsp,
  output logic       [NUM_HOSTS-1:0] home_xbar_birsp_pop,
  output bi_id_t                     arb_bi_rsp_id_p0,
  input  logic       [   LINE_W-1:0] bi_arb_rsp_line_p0,

  // Configuration ops
  input  logic    cap_home_cfg_valid,
  input  cfg_op_t cap_home_cfg,
  output logic    home_cap_cfg_ready,
  input  logic    fw_arb_cfg_ready,
  output logic    arb_fw_cfg_valid,
  output cfg_op_t arb_fw_cfg,

  // Background ops
  input  logic   san_home_bg_valid,
  input  bg_op_t san_home_bg,
  output logic   home_san_bg_ready,

  // Replay head
  input  logic     trk_arb_replay_valid,
  input  home_op_t trk_arb_replay,
  input  logic     trk_arb_replay_background,
  output logic     arb_trk_replay_pop,

  // Pipeline occupancy and tracker room
  input logic                   pipe_arb_busy,
  input logic                   pipe_arb_hold,
  input logic [ClaimCountW-1:0] pipe_arb_claims,
  input logic [     CountW-1:0] trk_arb_free_count,

  // Op entering P0
  output logic                 arb_pipe_valid_p0,
  output home_op_t             arb_pipe_op_p0,
  output logic                 arb_pipe_background_p0,
  output logic                 arb_pipe_new_p0,
  output logic     [DataW-1:0] arb_pipe_data_p0,
  output logic     [MaskW-1:0] arb_pipe_mask_p0
);

  localparam int unsigned PickLimit = 32;
  localparam int unsigned PickW = $clog2(PickLimit);

  // Take counts halve once per DecayCycles cycles, so none passes twice that
  localparam int unsigned DecayCycles = 128;
  localparam int unsigned DecayW = $clog2(DecayCycles);
  localparam int unsigned TakeCountW = $clog2(2 * DecayCycles + 1);

  logic                                      cfg_wait;
  logic                                      entry_ok;
  logic                                      other_pick;
  logic     [     PickW-1:0]                 bg_passed_q;
  logic                                      bg_aged_q;
  logic     [ NUM_HOSTS-1:0]                 host_read;
  logic     [ NUM_HOSTS-1:0]                 host_eligible;
  logic     [ NUM_HOSTS-1:0]                 host_passed;
  logic     [ NUM_HOSTS-1:0]                 host_preferred;
  logic     [    DecayW-1:0]                 decay_timer_q;
  logic                                      decay_tick;
  logic     [ NUM_HOSTS-1:0][TakeCountW-1:0] take_count_q;
  logic     [ NUM_HOSTS-1:0][ NUM_HOSTS-1:0] take_fewer_q;
  logic     [ NUM_HOSTS-1:0]                 host_grant;
  logic                                      host_any;
  logic     [HostIndexW-1:0]                 host_index;
  logic     [ NUM_HOSTS-1:0]                 birsp_grant;
  logic                                      birsp_any;
  logic     [HostIndexW-1:0]                 birsp_index;

  logic                                      take_cfg;
  logic                                      take_aged_bg;
  logic                                      take_birsp;
  logic                                      take_replay;
  logic                                      take_host;
  logic                                      take_bg;

  dec_req_t                                  host_req;
  meta_e                                     host_meta;

  // Check room for one op
  // The free count leaves out the eviction entries, which sit above the request entries.
  assign entry_ok   = (trk_arb_free_count > CountW'(pipe_arb_claims));

  // Hold for a configuration op
  assign cfg_wait   = cap_home_cfg_valid && fw_arb_cfg_ready;

  // Count the picks that pass the background head
  // The count advances on picks, never on cycles, so a home whose slots come
  // rarely still gives the hosts 32 picks for every aged background op.
  assign other_pick = take_birsp || take_replay || take_host;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_passed_q <= '0;
      bg_aged_q   <= 1'b0;
    end else if (!san_home_bg_valid || home_san_bg_ready) begin
      bg_passed_q <= '0;
      bg_aged_q   <= 1'b0;
    end else if (other_pick && !bg_aged_q) begin
      bg_passed_q <= bg_passed_q + 1'b1;
      bg_aged_q   <= (bg_passed_q == PickW'(PickLimit - 1));
    end
  end

  // Pick a host head
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      host_read[h] = (xbar_home_req[h].opcode == OP_RD);
    end
  end

  assign host_eligible = xbar_home_req_valid & ~quota_arb_full & ~(rquota_arb_full & host_read);

  // Count recent takes of each host
  // A host that floods the home builds the largest count and gives way to the
  // others, so its requests use only the slots that they leave and a light
  // host's burst is not spread out behind them.
  assign decay_tick = (decay_timer_q == DecayW'(DecayCycles - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decay_timer_q <= '0;
    end else begin
      decay_timer_q <= decay_timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_count_q <= '0;
    end else if (decay_tick || take_host) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        take_count_q[h] <= (decay_tick ? (take_count_q[h] >> 1) : take_count_q[h]) +
                           TakeCountW'(home_xbar_req_pop[h]);
      end
    end
  end

  // Compare the counts of each pair, a cycle behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_fewer_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        for (int unsigned g = 0; g < NUM_HOSTS; g++) begin
          take_fewer_q[h][g] <= (take_count_q[h] < take_count_q[g]);
        end
      end
    end
  end

  // Prefer the eligible hosts with the fewest recent takes
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      host_passed[h] = 1'b0;
      for (int unsigned g = 0; g < NUM_HOSTS; g++) begin
        host_passed[h] |= host_eligible[g] && take_fewer_q[g][h];
      end
    end
  end

  assign host_preferred = host_eligible & ~host_passed;

  lpc_rr_arb #(
    .N(NUM_HOSTS)
  ) u_host_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (host_preferred),
    .advance    (take_host),
    .grant      (host_grant),
    .grant_valid(host_any),
    .grant_index(host_index)
  );

  // Lowest BIRSP head first
  always_comb begin
    birsp_grant = xbar_home_birsp_valid & ~(xbar_home_birsp_valid - 1'b1);
    birsp_any   = |xbar_home_birsp_valid;
    birsp_index = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      birsp_index |= birsp_grant[h] ? HostIndexW'(h) : '0;
    end
  end

  // Select by priority
  always_comb begin
    take_cfg     = 1'b0;
    take_aged_bg = 1'b0;
    take_birsp   = 1'b0;
    take_replay  = 1'b0;
    take_host    = 1'b0;
    take_bg      = 1'b0;
    if (pipe_arb_hold) begin
      // The op in P1 waits for its snoop-filter set
    end else if (cfg_wait) begin
      take_cfg = !pipe_arb_busy;
    end else if (san_home_bg_valid && bg_aged_q && entry_ok && !quota_arb_bg_full) begin
      take_aged_bg = 1'b1;
    end else if (birsp_any) begin
      take_birsp = 1'b1;
    end else if (trk_arb_replay_valid) begin
      take_replay = 1'b1;
    end else if (host_any && entry_ok) begin
      take_host = 1'b1;
    end else if (san_home_bg_valid && entry_ok && !quota_arb_bg_full) begin
      take_bg = 1'b1;
    end
  end

  assign home_cap_cfg_ready  = take_cfg;
  assign arb_fw_cfg_valid    = take_cfg;
  assign arb_fw_cfg          = cap_home_cfg;
  assign home_san_bg_ready   = take_aged_bg || take_bg;
  assign home_xbar_birsp_pop = take_birsp ? birsp_grant : '0;
  assign arb_trk_replay_pop  = take_replay;
  assign home_xbar_req_pop   = take_host ? host_grant : '0;

  // Demote illegal meta to NC
  assign host_req            = xbar_home_req[host_index];

  always_comb begin
    host_meta = host_req.meta;
    if (host_req.opcode == OP_RD && host_req.meta == META_WB) begin
      host_meta = META_NC;
    end
    if (host_req.opcode != OP_RD && (host_req.meta == META_S || host_req.meta == META_E)) begin
      host_meta = META_NC;
    end
  end

  // Form the P0 op
  always_comb begin
    arb_pipe_valid_p0      = take_aged_bg || take_birsp || take_replay || take_host || take_bg;
    arb_pipe_new_p0        = take_aged_bg || take_host || take_bg;
    arb_pipe_background_p0 = 1'b0;
    arb_pipe_op_p0         = '0;
    arb_pipe_data_p0       = '0;
    arb_pipe_mask_p0       = '1;
    if (take_aged_bg || take_bg) begin
      arb_pipe_op_p0.source  = SRC_OP_BG;
      arb_pipe_op_p0.opcode  = (san_home_bg.kind == BG_ZERO_WRITE) ? OP_WR : OP_RD;
      arb_pipe_op_p0.meta    = META_NC;
      arb_pipe_op_p0.line    = san_home_bg.line;
      arb_pipe_op_p0.bg_kind = san_home_bg.kind;
      arb_pipe_background_p0 = 1'b1;
    end else if (take_birsp) begin
      // The tag field carries the BI id with the dirty and poison bits above it
      arb_pipe_op_p0.source = SRC_OP_BIRSP;
      arb_pipe_op_p0.host = xbar_home_birsp[birsp_index].host;
      arb_pipe_op_p0.tag = TagW'({
        xbar_home_birsp[birsp_index].poison,
        xbar_home_birsp[birsp_index].dirty,
        xbar_home_birsp[birsp_index].id
      });
      arb_pipe_op_p0.line = LocalLineW'(bi_arb_rsp_line_p0);
      arb_pipe_data_p0 = xbar_home_birsp[birsp_index].data;
    end else if (take_replay) begin
      arb_pipe_op_p0         = trk_arb_replay;
      arb_pipe_background_p0 = trk_arb_replay_background;
    end else if (take_host) begin
      arb_pipe_op_p0.source = SRC_OP_HOST;
      arb_pipe_op_p0.opcode = host_req.opcode;
      arb_pipe_op_p0.meta   = host_meta;
      arb_pipe_op_p0.host   = host_req.host;
      arb_pipe_op_p0.tag    = host_req.tag;
      arb_pipe_op_p0.line   = host_req.line;
      arb_pipe_data_p0      = host_req.data;
      arb_pipe_mask_p0      = (host_req.opcode == OP_WRP) ? host_req.mask : '1;
    end
  end

  assign arb_bi_rsp_id_p0 = xbar_home_birsp[birsp_index].id;

  // Unused home field
  logic unused_arb;
  assign unused_arb = ^host_req.home;

endmodule
