// Home reserve checker

module lpc_home_reserve_chk #(
  parameter  int unsigned NUM_HOSTS = 4,
  parameter  int unsigned CAPACITY  = 64,
  parameter  int unsigned FREE_W    = 2,
  parameter  int unsigned COUNT_W   = 13,
  parameter  int unsigned BACKGROUND_RESERVE = 0
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic [NUM_HOSTS-1:0]               unit_take,
  input logic [NUM_HOSTS-1:0][FREE_W-1:0]   unit_free,
  input logic                               background_take,
  input logic [FREE_W-1:0]                  background_free,
  input logic [NUM_HOSTS-1:0]               reserve_full,
  input logic                               background_full,
  input logic [COUNT_W-1:0]                 background_use_q,
  input logic [NUM_HOSTS-1:0][COUNT_W-1:0]  use_q,
  input logic [NUM_HOSTS-1:0][COUNT_W-1:0]  applied_q,
  input logic [NUM_HOSTS-1:0][COUNT_W-1:0]  reserve_q,
  input logic [NUM_HOSTS-1:0]               below_reserve_q,
  input logic                               pool_take,
  input logic                               raise_step,
  input logic                               pool_open
);

  int unsigned committed;

  // Sum held and reserved units
  always_comb begin
    committed = (32'(background_use_q) > BACKGROUND_RESERVE) ? 32'(background_use_q) :
                                                               BACKGROUND_RESERVE;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      committed += (use_q[h] > applied_q[h]) ? 32'(use_q[h]) : 32'(applied_q[h]);
    end
  end

  // One unit per cycle, never to a host that may not take one
  a_take_onehot : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({unit_take, background_take}))
  else $error("%m: more than one unit taken in a cycle");

  a_take_allowed : assert property (@(posedge clk) disable iff (!rst_n)
    (unit_take & reserve_full) == '0 && !(background_take && background_full))
  else $error("%m: unit taken by a host at its quota, reserve and pool, or by background");

  a_background_free_held : assert property (@(posedge clk) disable iff (!rst_n)
    32'(background_free) <= 32'(background_use_q))
  else $error("%m: background gave back %0d units while holding %0d", background_free,
              background_use_q);

  // The pool is never overdrawn, so every unused reserve is free
  a_pool_never_negative : assert property (@(posedge clk) disable iff (!rst_n)
    committed <= CAPACITY)
  else $error("%m: hosts hold or reserve %0d units of %0d", committed, CAPACITY);

  // Background takes above its own reserve come from the open pool, and one
  // within it is always possible
  logic background_below;

  if (BACKGROUND_RESERVE > 0) begin : g_background_reserve
    assign background_below = (32'(background_use_q) < BACKGROUND_RESERVE);
  end else begin : g_no_background_reserve
    assign background_below = 1'b0;
  end

  a_background_pool_take : assert property (@(posedge clk) disable iff (!rst_n)
    background_take && !background_below |-> pool_take && pool_open)
  else $error("%m: background drew on the pool uncounted or while it was closed");

  a_background_reserve_open : assert property (@(posedge clk) disable iff (!rst_n)
    background_below |-> !background_full)
  else $error("%m: background held back below its own reserve");

  // A raise step and a pool take never share a cycle
  a_pool_one_consumer : assert property (@(posedge clk) disable iff (!rst_n)
    !(pool_take && raise_step))
  else $error("%m: raise step and pool take in one cycle");

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    // Give back held units only
    a_free_held : assert property (@(posedge clk) disable iff (!rst_n)
      32'(unit_free[h]) <= 32'(use_q[h]))
    else $error("%m: host %0d gave back %0d units while holding %0d", h, unit_free[h],
                use_q[h]);

    // Pool use above the reserve
    a_pool_take_counted : assert property (@(posedge clk) disable iff (!rst_n)
      unit_take[h] && !below_reserve_q[h] |-> pool_take)
    else $error("%m: host %0d drew on the pool uncounted", h);

    // An applied reserve rises one unit per step and never past its register
    a_raise_step : assert property (@(posedge clk) disable iff (!rst_n)
      32'(applied_q[h]) <= 32'($past(applied_q[h])) + 1)
    else $error("%m: host %0d reserve rose by more than one unit", h);

    a_applied_bound : assert property (@(posedge clk) disable iff (!rst_n)
      applied_q[h] > $past(applied_q[h]) |-> applied_q[h] <= $past(reserve_q[h]))
    else $error("%m: host %0d reserve applied past its register", h);
  end

endmodule
