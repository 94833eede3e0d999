// Home source arbiter proof

module lpc_home_arb_formal
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 2,
  parameter  int unsigned TRACKER_ENTRIES = 8,
  localparam int unsigned NUM_MEDIA       = 1,
  localparam int unsigned LineW           = 16,
  localparam int unsigned HomeEntries     = home_entries(TRACKER_ENTRIES, NUM_MEDIA),
  localparam int unsigned CountW          = $clog2(HomeEntries + 1),
  localparam int unsigned PickLimit       = 32,
  localparam int unsigned WaitW           = 7,
  localparam int unsigned HalvePeriod     = 128,
  localparam int unsigned HalveW          = $clog2(HalvePeriod),
  localparam int unsigned TakeLimit       = 2 * HalvePeriod,
  localparam int unsigned TakeW           = $clog2(TakeLimit + 1)
) (
  input logic clk,

  input logic       [NUM_HOSTS-1:0] xbar_home_req_valid,
  input dec_req_t   [NUM_HOSTS-1:0] xbar_home_req,
  input logic       [NUM_HOSTS-1:0] quota_arb_full,
  input logic       [NUM_HOSTS-1:0] rquota_arb_full,
  input logic                       quota_arb_bg_full,
  input logic       [NUM_HOSTS-1:0] xbar_home_birsp_valid,
  input birsp_msg_t [NUM_HOSTS-1:0] xbar_home_birsp,
  input logic       [    LineW-1:0] bi_arb_rsp_line_p0,
  input logic                       cap_home_cfg_valid,
  input cfg_op_t                    cap_home_cfg,
  input logic                       fw_arb_cfg_ready,
  input logic                       san_home_bg_valid,
  input bg_op_t                     san_home_bg,
  input logic                       trk_arb_replay_valid,
  input home_op_t                   trk_arb_replay,
  input logic                       trk_arb_replay_background,
  input logic                       pipe_arb_busy,
  input logic                       pipe_arb_hold,
  input logic       [          2:0] pipe_arb_claims,
  input logic       [   CountW-1:0] trk_arb_free_count,
  input logic                       eager
);

  logic     [NUM_HOSTS-1:0] home_xbar_req_pop;
  logic     [NUM_HOSTS-1:0] home_xbar_birsp_pop;
  bi_id_t                   arb_bi_rsp_id_p0;
  logic                     home_cap_cfg_ready;
  logic                     arb_fw_cfg_valid;
  cfg_op_t                  arb_fw_cfg;
  logic                     home_san_bg_ready;
  logic                     arb_trk_replay_pop;
  logic                     arb_pipe_valid_p0;
  home_op_t                 arb_pipe_op_p0;
  logic                     arb_pipe_background_p0;
  logic                     arb_pipe_new_p0;
  logic     [    DataW-1:0] arb_pipe_data_p0;
  logic     [    MaskW-1:0] arb_pipe_mask_p0;
  logic                     first_q = 1'b1;
  logic                     rst_n;
  logic                     eager_q;
  logic                     slot;
  logic                     host_slot;
  logic     [NUM_HOSTS-1:0] head_read;
  logic     [NUM_HOSTS-1:0] eligible;
  logic                     other_pick;

  lpc_home_arb #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .LINE_W         (LineW),
    .FEATURE_SF     (1'b0)
  ) u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .xbar_home_req_valid      (xbar_home_req_valid),
    .xbar_home_req            (xbar_home_req),
    .home_xbar_req_pop        (home_xbar_req_pop),
    .quota_arb_full           (quota_arb_full),
    .rquota_arb_full          (rquota_arb_full),
    .quota_arb_bg_full        (quota_arb_bg_full),
    .xbar_home_birsp_valid    (xbar_home_birsp_valid),
    .xbar_home_birsp          (xbar_home_birsp),
    .home_xbar_birsp_pop      (home_xbar_birsp_pop),
    .arb_bi_rsp_id_p0         (arb_bi_rsp_id_p0),
    .bi_arb_rsp_line_p0       (bi_arb_rsp_line_p0),
    .cap_home_cfg_valid       (cap_home_cfg_valid),
    .cap_home_cfg             (cap_home_cfg),
    .home_cap_cfg_ready       (home_cap_cfg_ready),
    .fw_arb_cfg_ready         (fw_arb_cfg_ready),
    .arb_fw_cfg_valid         (arb_fw_cfg_valid),
    .arb_fw_cfg               (arb_fw_cfg),
    .san_home_bg_valid        (san_home_bg_valid),
    .san_home_bg              (san_home_bg),
    .home_san_bg_ready        (home_san_bg_ready),
    .trk_arb_replay_valid     (trk_arb_replay_valid),
    .trk_arb_replay           (trk_arb_replay),
    .trk_arb_replay_background(trk_arb_replay_background),
    .arb_trk_replay_pop       (arb_trk_replay_pop),
    .pipe_arb_busy            (pipe_arb_busy),
    .pipe_arb_hold            (pipe_arb_hold),
    .pipe_arb_claims          (pipe_arb_claims),
    .trk_arb_free_count       (trk_arb_free_count),
    .arb_pipe_valid_p0        (arb_pipe_valid_p0),
    .arb_pipe_op_p0           (arb_pipe_op_p0),
    .arb_pipe_background_p0   (arb_pipe_background_p0),
    .arb_pipe_new_p0          (arb_pipe_new_p0),
    .arb_pipe_data_p0         (arb_pipe_data_p0),
    .arb_pipe_mask_p0         (arb_pipe_mask_p0)
  );

  // Reset, then run
  // Reset is driven here rather than assumed, because ABC's scorr ignores
  // assumptions and would then not match the take counts with the arbiter's.
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // A slot is a cycle in which the pipeline is not held, no configuration op
  // waits and the tracker has room beyond the ops already in the pipeline
  assign slot      = !pipe_arb_hold && !(cap_home_cfg_valid && fw_arb_cfg_ready) &&
                     (trk_arb_free_count > CountW'(pipe_arb_claims));
  assign host_slot = slot && (xbar_home_birsp_valid == '0) && !trk_arb_replay_valid;
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      head_read[h] = (xbar_home_req[h].opcode == OP_RD);
    end
  end

  assign eligible  = xbar_home_req_valid & ~quota_arb_full & ~(rquota_arb_full & head_read);

  // Picks of the bound
  assign other_pick = arb_pipe_valid_p0 && !home_san_bg_ready;

  // Slots are free inputs, and eager runs offer a host slot in every cycle
  always_ff @(posedge clk) begin
    if (first_q) begin
      eager_q <= eager;
    end
  end

  always_comb begin
    if (!first_q && eager_q) begin
      assume (host_slot);
    end
  end

  // One source per pick
  always_comb begin
    if (rst_n) begin
      assert ((home_xbar_req_pop & (home_xbar_req_pop - 1'b1)) == '0);
      assert ((home_xbar_req_pop & ~eligible) == '0);
      assert (!(home_san_bg_ready && (home_xbar_req_pop != '0)));
      assert (!(home_san_bg_ready && (home_xbar_birsp_pop != '0)));
      assert (!(home_san_bg_ready && arb_trk_replay_pop));
    end
  end

  // Count the takes of each host, halving every count once per period
  logic [   HalveW-1:0]                 halve_timer_q;
  logic                                 halve;
  logic [NUM_HOSTS-1:0][     TakeW-1:0] takes_q;
  logic [NUM_HOSTS-1:0][ NUM_HOSTS-1:0] fewer_q;
  logic [NUM_HOSTS-1:0]                 passed_by_fewer;

  assign halve = (halve_timer_q == HalveW'(HalvePeriod - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halve_timer_q <= '0;
      takes_q       <= '0;
      fewer_q       <= '0;
    end else begin
      halve_timer_q <= halve_timer_q + 1'b1;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        takes_q[h] <= (halve ? (takes_q[h] >> 1) : takes_q[h]) + TakeW'(home_xbar_req_pop[h]);
        for (int unsigned g = 0; g < NUM_HOSTS; g++) begin
          fewer_q[h][g] <= (takes_q[h] < takes_q[g]);
        end
      end
    end
  end

  // Find the hosts beside an eligible host with fewer takes a cycle ago
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      passed_by_fewer[h] = 1'b0;
      for (int unsigned g = 0; g < NUM_HOSTS; g++) begin
        passed_by_fewer[h] |= eligible[g] && fewer_q[g][h];
      end
    end
  end

  // Pop only among the fewest takes
  // A count holds at most half a period after each halving plus one take per
  // cycle since, which stays within the limit. The bound is asserted in that
  // inductive form because PDR does not find it from the limit alone.
  always_comb begin
    if (rst_n) begin
      assert ((home_xbar_req_pop & passed_by_fewer) == '0);
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        assert (takes_q[h] <= TakeW'(HalvePeriod) + TakeW'(halve_timer_q));
      end
    end
  end

  // Count the slots a waiting background op is passed over, each of which is a
  // pick of another source
  logic [WaitW-1:0] background_slots_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background_slots_q <= '0;
    end else if (!san_home_bg_valid || home_san_bg_ready) begin
      background_slots_q <= '0;
    end else if (slot && !quota_arb_bg_full) begin
      background_slots_q <= background_slots_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (background_slots_q <= WaitW'(PickLimit));
    end
  end

  // Count grants to other hosts, background picks and cycles while a host is
  // eligible, two background picks in one wait being 32 other picks apart.
  // The grant and cycle counts restart while a host with fewer takes is
  // eligible, because the host then waits for it by design.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic [WaitW-1:0] passed_q;
    logic [WaitW-1:0] cycles_q;
    logic             background_seen_q;
    logic [WaitW-1:0] since_background_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        background_seen_q  <= 1'b0;
        since_background_q <= '0;
      end else if (!eligible[h] || home_xbar_req_pop[h]) begin
        background_seen_q  <= 1'b0;
        since_background_q <= '0;
      end else if (home_san_bg_ready) begin
        background_seen_q  <= 1'b1;
        since_background_q <= '0;
      end else if (other_pick && (since_background_q < WaitW'(PickLimit))) begin
        since_background_q <= since_background_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n && eligible[h] && home_san_bg_ready) begin
        assert (!background_seen_q || (since_background_q == WaitW'(PickLimit)));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
        cycles_q <= '0;
      end else if (!eligible[h] || passed_by_fewer[h] || home_xbar_req_pop[h]) begin
        passed_q <= '0;
        cycles_q <= '0;
      end else begin
        passed_q <= passed_q + WaitW'(home_xbar_req_pop != '0);
        cycles_q <= cycles_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (passed_q <= WaitW'(NUM_HOSTS - 1));
        if (eager_q) begin
          assert (cycles_q <= WaitW'(NUM_HOSTS));
        end
      end
    end
  end

endmodule
