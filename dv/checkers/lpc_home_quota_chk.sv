// Tracker quota checker

module lpc_home_quota_chk
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS    = 4,
  parameter  int unsigned HOME_ENTRIES = 64,
  parameter  int unsigned REQ_ENTRIES  = 64,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES),
  localparam int unsigned CountW       = $clog2(HOME_ENTRIES + 1),
  localparam int unsigned Classes      = NUM_HOSTS + 1
) (
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   pipe_quota_alloc_valid,
  input logic       [      EntryW-1:0]          pipe_quota_alloc_entry,
  input op_source_e                             pipe_quota_alloc_source,
  input logic                                   pipe_quota_alloc_background,
  input logic       [       HostW-1:0]          pipe_quota_alloc_host,
  input logic       [HOME_ENTRIES-1:0]          trk_quota_freed,
  input logic       [     Classes-1:0][CountW-1:0] unit_free
);

  logic                    owning;
  int unsigned             owning_class;
  logic [HOME_ENTRIES-1:0] owned_q;
  int unsigned             owner_q        [HOME_ENTRIES];
  logic [CountW-1:0]       freed_count    [Classes];
  logic [CountW-1:0]       freed_count_q  [Classes];
  logic [CountW-1:0]       freed_count_qq [Classes];

  // Owning allocations
  // A new host request or background op owns its request entry. Replays and
  // eviction entries own nothing.
  always_comb begin
    owning = pipe_quota_alloc_valid && (int'(pipe_quota_alloc_entry) < REQ_ENTRIES) &&
             ((!pipe_quota_alloc_background && pipe_quota_alloc_source == SRC_OP_HOST) ||
              (pipe_quota_alloc_background && pipe_quota_alloc_source == SRC_OP_BG));
    owning_class = pipe_quota_alloc_background ? NUM_HOSTS : int'(pipe_quota_alloc_host);
  end

  // Track the owner of every entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= owned_q & ~trk_quota_freed;
      if (owning) begin
        owned_q[pipe_quota_alloc_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (owning) begin
      owner_q[pipe_quota_alloc_entry] <= owning_class;
    end
  end

  a_owner_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    owning |-> !owned_q[pipe_quota_alloc_entry] || trk_quota_freed[pipe_quota_alloc_entry])
  else $error("%m: entry %0d allocated again while still owned", pipe_quota_alloc_entry);

  a_owner_class :
  assert property (@(posedge clk) disable iff (!rst_n) owning |-> owning_class < Classes)
  else $error("%m: allocation names host %0d of %0d", pipe_quota_alloc_host, NUM_HOSTS);

  // Count owned frees per class
  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      freed_count[c] = '0;
    end
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      if (owned_q[e] && trk_quota_freed[e] && owner_q[e] < Classes) begin
        freed_count[owner_q[e]] += CountW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < Classes; c++) begin
        freed_count_q[c]  <= '0;
        freed_count_qq[c] <= '0;
      end
    end else begin
      freed_count_q  <= freed_count;
      freed_count_qq <= freed_count_q;
    end
  end

  // Every owned free reaches its class, two cycles later
  for (genvar c = 0; c < Classes; c++) begin : g_class
    a_free_returned :
    assert property (@(posedge clk) disable iff (!rst_n) unit_free[c] == freed_count_qq[c])
    else
      $error("%m: class %0d gets %0d freed units, %0d were freed", c, unit_free[c],
             freed_count_qq[c]);
  end

endmodule
