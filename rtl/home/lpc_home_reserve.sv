// Home resource reserve and pool

module lpc_home_reserve #(
  parameter  int unsigned NUM_HOSTS          = 4,
  parameter  int unsigned CAPACITY           = 64,
  parameter  int unsigned LIMIT_W            = 12,
  parameter  int unsigned FREE_W             = 2,
  parameter  int unsigned RESERVE_RESET      = 8,
  parameter  int unsigned BACKGROUND_RESERVE = 0,
  localparam int unsigned CapW               = $clog2(CAPACITY + 1),
  localparam int unsigned CountW             = ((LIMIT_W > CapW) ? LIMIT_W : CapW) + 1
) (
  input logic clk,
  input logic rst_n,

  // Host settings
  input logic [NUM_HOSTS-1:0][LIMIT_W-1:0] cfg_quota,
  input logic [NUM_HOSTS-1:0][LIMIT_W-1:0] cfg_reserve,

  // Units taken and given back
  // At most one unit is taken per cycle, by a host or by background.
  input logic [NUM_HOSTS-1:0]             unit_take,
  input logic [NUM_HOSTS-1:0][FREE_W-1:0] unit_free,
  input logic                             background_take,
  input logic [   FREE_W-1:0]             background_free,

  // Full flags
  output logic [NUM_HOSTS-1:0] reserve_full,
  output logic                 background_full
);

  localparam int unsigned GroupSize = 4;
  localparam int unsigned Classes = NUM_HOSTS + 1;
  localparam int unsigned Groups = (Classes + GroupSize - 1) / GroupSize;
  localparam int unsigned SumW = CountW + $clog2(NUM_HOSTS + 1) + 1;
  localparam int unsigned BaseW = SumW + 1;
  localparam int unsigned Unseen = 3;
  localparam int unsigned UnseenW = $clog2(Unseen + 1);

  // Reset sums per group
  // The background class is numbered after the hosts.
  function automatic int unsigned group_reset(int unsigned group);
    int unsigned sum = 0;
    for (int unsigned c = group * GroupSize; c < (group + 1) * GroupSize; c++) begin
      if (c < NUM_HOSTS) begin
        sum += RESERVE_RESET;
      end else if (c == NUM_HOSTS) begin
        sum += BACKGROUND_RESERVE;
      end
    end
    return sum;
  endfunction

  logic        [NUM_HOSTS-1:0][CountW-1:0] quota_q;
  logic        [NUM_HOSTS-1:0][CountW-1:0] reserve_q;
  logic        [NUM_HOSTS-1:0][CountW-1:0] use_q;
  logic        [NUM_HOSTS-1:0][CountW-1:0] applied_q;
  logic        [NUM_HOSTS-1:0][CountW-1:0] applied_next;
  logic        [NUM_HOSTS-1:0][CountW-1:0] applied_step;
  logic        [NUM_HOSTS-1:0]             applied_load;
  logic        [NUM_HOSTS-1:0]             below_quota_q;
  logic        [NUM_HOSTS-1:0]             below_reserve_q;
  logic        [   CountW-1:0]             background_use_q;
  logic        [   CountW-1:0]             background_use_kept;
  logic        [   CountW-1:0]             background_use_taken;
  logic                                    background_use_load;
  logic                                    below_background_q;
  logic        [  Classes-1:0][CountW-1:0] held_q;
  logic        [   Groups-1:0][  SumW-1:0] group_q;
  logic        [   Groups-1:0][  SumW-1:0] group_sum;
  logic        [     SumW-1:0]             held_total;
  logic signed [    BaseW-1:0]             pool_base_q;
  logic        [   Unseen-1:0]             unseen_q;
  logic        [  UnseenW-1:0]             unseen_count;
  logic                                    pool_room_q;
  logic                                    room_kept;
  logic                                    room_taken;
  logic                                    raise_pending_q;

  logic        [NUM_HOSTS-1:0]             raise_want;
  logic        [NUM_HOSTS-1:0]             lower_want;
  logic        [NUM_HOSTS-1:0]             raise_pick;
  logic                                    raise_step;
  logic                                    pool_open;
  logic                                    pool_take;
  logic                                    background_pool_take;
  logic                                    consume;

  // Register the settings
  // A quota of 0 counts as 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_q   <= '1;
      reserve_q <= {NUM_HOSTS{CountW'(RESERVE_RESET)}};
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        quota_q[h]   <= (cfg_quota[h] == '0) ? CountW'(1) : CountW'(cfg_quota[h]);
        reserve_q[h] <= CountW'(cfg_reserve[h]);
      end
    end
  end

  // Apply reserve changes
  // A lower reserve applies at once, and a higher one rises one unit per step
  // from the pool.
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      raise_want[h] = (applied_q[h] < reserve_q[h]);
      lower_want[h] = (reserve_q[h] < applied_q[h]);
    end
  end

  assign raise_step = pool_room_q && raise_pending_q && (raise_want != '0);
  assign raise_pick = raise_step ? (raise_want & (~raise_want + 1'b1)) : '0;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      applied_load[h] = lower_want[h] || raise_pick[h];
      applied_step[h] = lower_want[h] ? reserve_q[h] : applied_q[h] + 1'b1;
      applied_next[h] = applied_load[h] ? applied_step[h] : applied_q[h];
    end
  end

  // Gate pool takes
  // Hosts and background ops draw on the pool only while no raise waits for it,
  // so a raise step and a pool take never fall in one cycle.
  assign pool_open = pool_room_q && !raise_pending_q;
  assign background_pool_take = background_take && !below_background_q;
  assign pool_take = ((unit_take & ~below_reserve_q) != '0) || background_pool_take;
  assign consume = pool_take || raise_step;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_applied
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        applied_q[h] <= CountW'(RESERVE_RESET);
      end else if (applied_load[h]) begin
        applied_q[h] <= applied_step[h];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_pending_q <= 1'b0;
    end else begin
      raise_pending_q <= (raise_want != '0);
    end
  end

  // Count host use
  // A take counts at once and a free as it arrives. Both outcomes of the take
  // are compared from registered state.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic [CountW-1:0] use_kept;
    logic [CountW-1:0] use_taken;
    logic              use_load;

    assign use_kept  = use_q[h] - CountW'(unit_free[h]);
    assign use_taken = use_kept + 1'b1;
    assign use_load  = unit_take[h] || (unit_free[h] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        use_q[h] <= '0;
      end else if (use_load) begin
        use_q[h] <= unit_take[h] ? use_taken : use_kept;
      end
    end

    // Load the flags every cycle, because the settings can change on their own
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        below_quota_q[h]   <= 1'b1;
        below_reserve_q[h] <= (RESERVE_RESET > 0);
      end else if (unit_take[h]) begin
        below_quota_q[h]   <= (use_taken < quota_q[h]);
        below_reserve_q[h] <= (use_taken < applied_next[h]);
      end else begin
        below_quota_q[h]   <= (use_kept < quota_q[h]);
        below_reserve_q[h] <= (use_kept < applied_next[h]);
      end
    end
  end

  // Count background units
  // The first BACKGROUND_RESERVE units come from the background reserve and the
  // rest from the pool. The reserve flag is compared for both outcomes of the
  // take, as the host flags are.
  assign background_use_kept  = background_use_q - CountW'(background_free);
  assign background_use_taken = background_use_kept + 1'b1;
  assign background_use_load  = background_take || (background_free != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background_use_q <= '0;
    end else if (background_use_load) begin
      background_use_q <= background_take ? background_use_taken : background_use_kept;
    end
  end

  if (BACKGROUND_RESERVE > 0) begin : g_background_reserve
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        below_background_q <= 1'b1;
      end else if (background_take) begin
        below_background_q <= (background_use_taken < CountW'(BACKGROUND_RESERVE));
      end else begin
        below_background_q <= (background_use_kept < CountW'(BACKGROUND_RESERVE));
      end
    end
  end else begin : g_no_background_reserve
    assign below_background_q = 1'b0;
  end

  // Sum held and reserved units
  // The sum takes two stages, so an event reaches the pool base four cycles
  // after its own cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {CountW'(BACKGROUND_RESERVE), {NUM_HOSTS{CountW'(RESERVE_RESET)}}};
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        held_q[h] <= (use_q[h] > applied_q[h]) ? use_q[h] : applied_q[h];
      end
      held_q[NUM_HOSTS] <= (background_use_q > CountW'(BACKGROUND_RESERVE)) ?
                           background_use_q : CountW'(BACKGROUND_RESERVE);
    end
  end

  // Add each group
  always_comb begin
    group_sum = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned k = 0; k < GroupSize; k++) begin
        if (g * GroupSize + k < Classes) begin
          group_sum[g] = group_sum[g] + SumW'(held_q[g*GroupSize+k]);
        end
      end
    end
  end

  // Add the groups
  always_comb begin
    held_total = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      held_total = held_total + group_q[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        group_q[g] <= SumW'(group_reset(g));
      end
      pool_base_q <= BaseW'(CAPACITY) - BaseW'(NUM_HOSTS * RESERVE_RESET) -
                     BaseW'(BACKGROUND_RESERVE);
    end else begin
      group_q     <= group_sum;
      pool_base_q <= BaseW'(CAPACITY) - BaseW'(held_total);
    end
  end

  // Update the pool base
  // The base loses the units consumed since the events it holds, and the pool
  // room of the next cycle is decided for both outcomes of this one.
  always_comb begin
    unseen_count = '0;
    for (int unsigned u = 0; u < Unseen; u++) begin
      unseen_count = unseen_count + UnseenW'(unseen_q[u]);
    end
  end

  assign room_kept  = (pool_base_q > $signed(BaseW'(unseen_count)));
  assign room_taken = (pool_base_q > $signed(BaseW'(unseen_count) + BaseW'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unseen_q    <= '0;
      pool_room_q <= 1'b0;
    end else begin
      unseen_q <= {unseen_q[Unseen-2:0], consume};
      pool_room_q <= consume ? room_taken : room_kept;
    end
  end

  // Form the full flags
  assign reserve_full    = ~(below_quota_q & (below_reserve_q | {NUM_HOSTS{pool_open}}));
  assign background_full = !(below_background_q || pool_open);

endmodule
