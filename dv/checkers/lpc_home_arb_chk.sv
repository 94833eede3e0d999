// Home source arbiter checker

module lpc_home_arb_chk #(
  parameter  int unsigned NUM_HOSTS = 4,
  parameter  int unsigned COUNT_W   = 7,
  localparam int unsigned PickLimit = 32,
  localparam int unsigned WaitW     = 8
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [NUM_HOSTS-1:0] xbar_home_req_valid,
  input logic [NUM_HOSTS-1:0] quota_arb_full,
  input logic [NUM_HOSTS-1:0][NUM_HOSTS-1:0] take_fewer_q,
  input logic [NUM_HOSTS-1:0] rquota_arb_full,
  input logic                 quota_arb_bg_full,
  input logic [NUM_HOSTS-1:0] host_read,
  input logic [NUM_HOSTS-1:0] home_xbar_req_pop,
  input logic                 cap_home_cfg_valid,
  input logic                 fw_arb_cfg_ready,
  input logic                 san_home_bg_valid,
  input logic                 home_san_bg_ready,
  input logic                 arb_pipe_valid_p0,
  input logic                 pipe_arb_hold,
  input logic [        2:0]   pipe_arb_claims,
  input logic [COUNT_W-1:0]   trk_arb_free_count
);

  logic                 slot;
  logic                 other_pick;
  logic [NUM_HOSTS-1:0] eligible;
  logic [NUM_HOSTS-1:0] passed_by_fewer;
  logic [    WaitW-1:0] background_slots_q;

  // Slot conditions
  assign slot       = !pipe_arb_hold && !(cap_home_cfg_valid && fw_arb_cfg_ready) &&
                      (trk_arb_free_count > COUNT_W'(pipe_arb_claims));
  assign eligible   = xbar_home_req_valid & ~quota_arb_full & ~(rquota_arb_full & host_read);
  assign other_pick = arb_pipe_valid_p0 && !home_san_bg_ready;

  // Hosts beside an eligible host with fewer recent takes
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      passed_by_fewer[h] = 1'b0;
      for (int unsigned g = 0; g < NUM_HOSTS; g++) begin
        passed_by_fewer[h] |= eligible[g] && take_fewer_q[g][h];
      end
    end
  end

  // Count passed background slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background_slots_q <= '0;
    end else if (!san_home_bg_valid || home_san_bg_ready) begin
      background_slots_q <= '0;
    end else if (slot && !quota_arb_bg_full) begin
      background_slots_q <= background_slots_q + 1'b1;
    end
  end

  // Every slot that passes a waiting background op is a pick of another
  // source, so 32 picks bound the slots it is passed over
  a_background_picks :
  assert property (@(posedge clk) disable iff (!rst_n) background_slots_q <= WaitW'(PickLimit))
  else $error("%m: background op passed over %0d slots", background_slots_q);

  a_pop_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (home_xbar_req_pop & ~eligible) == '0)
  else $error("%m: host %b popped while not eligible", home_xbar_req_pop);

  a_pop_fewest :
  assert property (@(posedge clk) disable iff (!rst_n) (home_xbar_req_pop & passed_by_fewer) == '0)
  else $error("%m: host %b popped beside an eligible host with fewer takes", home_xbar_req_pop);

  // Host wait bound
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic [WaitW-1:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!eligible[h] || passed_by_fewer[h] || home_xbar_req_pop[h]) begin
        passed_q <= '0;
      end else if (home_xbar_req_pop != '0) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_host_turn :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q <= WaitW'(NUM_HOSTS - 1))
    else $error("%m: host %0d passed over %0d times", h, passed_q);

    // Background pick spacing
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

    a_host_background_picks :
    assert property (@(posedge clk) disable iff (!rst_n)
      eligible[h] && home_san_bg_ready |->
        !background_seen_q || (since_background_q == WaitW'(PickLimit)))
    else $error("%m: host %0d passed by background after %0d other picks", h, since_background_q);
  end

endmodule
