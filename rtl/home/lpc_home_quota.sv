// Per-host tracker quota of a home

module lpc_home_quota
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS    = 4,
  parameter  int unsigned HOME_ENTRIES = 64,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES)
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  qos_host_cfg_t [   NUM_HOSTS-1:0]     regs_home_qos,

  // Host requests taken by the arbiter
  input  logic          [   NUM_HOSTS-1:0]     arb_quota_take,

  // Entry allocation at P2 and entries freed
  input  logic                                 pipe_quota_alloc_valid,
  input  logic          [      EntryW-1:0]     pipe_quota_alloc_entry,
  input  op_source_e                           pipe_quota_alloc_source,
  input  logic                                 pipe_quota_alloc_background,
  input  logic          [       HostW-1:0]     pipe_quota_alloc_host,
  input  logic          [HOME_ENTRIES-1:0]     trk_quota_freed,

  // Hosts at their quota
  output logic          [   NUM_HOSTS-1:0]     quota_arb_full
);

  localparam int unsigned GroupSize   = 8;
  localparam int unsigned Groups      = (HOME_ENTRIES + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupCountW = $clog2(GroupSize + 1);
  localparam int unsigned CountW      = $clog2(HOME_ENTRIES + 1);
  localparam int unsigned UseW        = QuotaW + 1;

  // Owner of each entry that a host request holds
  logic [HOME_ENTRIES-1:0]                      owned_q;
  logic [       HostW-1:0]                      owner_q         [HOME_ENTRIES];
  logic [HOME_ENTRIES-1:0]                      freed_q;

  logic [   NUM_HOSTS-1:0][Groups-1:0][GroupCountW-1:0] group_freed_q;
  logic [   NUM_HOSTS-1:0][Groups-1:0][GroupCountW-1:0] group_freed_d;
  logic [   NUM_HOSTS-1:0][CountW-1:0]          freed_sum_q;
  logic [   NUM_HOSTS-1:0][CountW-1:0]          freed_sum_d;
  logic [   NUM_HOSTS-1:0][UseW-1:0]            use_q;
  logic [   NUM_HOSTS-1:0][UseW-1:0]            quota_q;
  logic [   NUM_HOSTS-1:0]                      full_q;
  logic                                         host_alloc;

  // Record the owner when a host request is allocated, other entries own nothing
  assign host_alloc = pipe_quota_alloc_valid && !pipe_quota_alloc_background &&
                      (pipe_quota_alloc_source == SRC_OP_HOST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      freed_q <= '0;
    end else begin
      for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
        if (host_alloc && (pipe_quota_alloc_entry == EntryW'(e))) begin
          owned_q[e] <= 1'b1;
        end else if (trk_quota_freed[e]) begin
          owned_q[e] <= 1'b0;
        end
      end
      freed_q <= trk_quota_freed & owned_q;
    end
  end

  always_ff @(posedge clk) begin
    if (host_alloc) begin
      owner_q[pipe_quota_alloc_entry] <= pipe_quota_alloc_host;
    end
  end

  // Count the freed entries of each host in two stages, per group of eight
  // and then in total. A freed entry leaves the use three cycles late, which
  // only holds a host back a little longer.
  always_comb begin
    group_freed_d = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        for (int unsigned b = 0; b < GroupSize; b++) begin
          if (g * GroupSize + b < HOME_ENTRIES) begin
            group_freed_d[h][g] += GroupCountW'(freed_q[g*GroupSize+b] &&
                                                (owner_q[g*GroupSize+b] == HostW'(h)));
          end
        end
      end
    end
  end

  always_comb begin
    freed_sum_d = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        freed_sum_d[h] += CountW'(group_freed_q[h][g]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_freed_q <= '0;
      freed_sum_q   <= '0;
    end else begin
      group_freed_q <= group_freed_d;
      freed_sum_q   <= freed_sum_d;
    end
  end

  // Register the quotas, 0 counts as 1, and hold no host back out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_q <= '1;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        quota_q[h] <= (regs_home_qos[h].tracker_quota == '0) ? UseW'(1)
                                                            : UseW'(regs_home_qos[h].tracker_quota);
      end
    end
  end

  // Count a take at once and a free late. Both outcomes of the take are
  // compared from registered state, and the take only selects one.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic [UseW-1:0] use_kept;
    logic [UseW-1:0] use_taken;

    assign use_kept  = use_q[h] - UseW'(freed_sum_q[h]);
    assign use_taken = use_kept + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        use_q[h]  <= '0;
        full_q[h] <= 1'b0;
      end else if (arb_quota_take[h]) begin
        use_q[h]  <= use_taken;
        full_q[h] <= (use_taken >= quota_q[h]);
      end else begin
        use_q[h]  <= use_kept;
        full_q[h] <= (use_kept >= quota_q[h]);
      end
    end
  end

  assign quota_arb_full = full_q;

endmodule
