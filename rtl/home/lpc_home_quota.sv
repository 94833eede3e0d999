// Home tracker quotas

module lpc_home_quota
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS    = 4,
  parameter  int unsigned HOME_ENTRIES = 64,
  parameter  int unsigned REQ_ENTRIES  = 64,
  parameter  int unsigned BG_ENTRIES   = 0,
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES)
) (
  input logic                          clk,
  input logic                          rst_n,
  input qos_host_cfg_t [NUM_HOSTS-1:0] regs_home_qos,

  // Ops taken by the arbiter
  input logic [NUM_HOSTS-1:0] arb_quota_take,
  input logic                 arb_quota_bg_take,

  // Allocated and freed entries
  input logic                          pipe_quota_alloc_valid,
  input logic       [      EntryW-1:0] pipe_quota_alloc_entry,
  input op_source_e                    pipe_quota_alloc_source,
  input logic                          pipe_quota_alloc_background,
  input logic       [       HostW-1:0] pipe_quota_alloc_host,
  input logic       [HOME_ENTRIES-1:0] trk_quota_freed,

  // Full flags
  output logic [NUM_HOSTS-1:0] quota_arb_full,
  output logic                 quota_arb_bg_full
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (HOME_ENTRIES + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupCountW = $clog2(GroupSize + 1);
  localparam int unsigned CountW = $clog2(HOME_ENTRIES + 1);
  localparam int unsigned Classes = NUM_HOSTS + 1;
  localparam int unsigned ClassW = $clog2(Classes);

  // Entry owners
  // The background class is numbered after the hosts.
  logic [HOME_ENTRIES-1:0]                              owned_q;
  logic [      ClassW-1:0]                              owner_q       [HOME_ENTRIES];
  logic [HOME_ENTRIES-1:0]                              owned_freed;

  logic [     Classes-1:0][Groups-1:0][GroupCountW-1:0] group_freed_q;
  logic [     Classes-1:0][Groups-1:0][GroupCountW-1:0] group_freed_d;
  logic [     Classes-1:0][CountW-1:0]                  freed_sum_q;
  logic [     Classes-1:0][CountW-1:0]                  freed_sum_d;
  logic                                                 freed_any;
  logic                                                 group_valid_q;
  logic                                                 sum_valid_q;
  logic [   NUM_HOSTS-1:0][QuotaW-1:0]                  cfg_quota;
  logic [   NUM_HOSTS-1:0][QuotaW-1:0]                  cfg_reserve;
  logic                                                 request_entry;
  logic                                                 host_alloc;
  logic                                                 bg_alloc;
  logic                                                 class_alloc;
  logic [      ClassW-1:0]                              alloc_class;

  // Record new owners
  // Replays and eviction entries own nothing.
  assign request_entry = (CountW'(pipe_quota_alloc_entry) < CountW'(REQ_ENTRIES));
  assign host_alloc    = pipe_quota_alloc_valid && !pipe_quota_alloc_background &&
                         (pipe_quota_alloc_source == SRC_OP_HOST) && request_entry;
  assign bg_alloc      = pipe_quota_alloc_valid && pipe_quota_alloc_background &&
                         (pipe_quota_alloc_source == SRC_OP_BG) && request_entry;
  assign class_alloc = host_alloc || bg_alloc;
  assign alloc_class = bg_alloc ? ClassW'(NUM_HOSTS) : ClassW'(pipe_quota_alloc_host);

  // Unused high host bits
  if (ClassW < HostW) begin : g_unused_host
    logic unused_host_bits;
    assign unused_host_bits = ^pipe_quota_alloc_host[HostW-1:ClassW];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
        if (class_alloc && (pipe_quota_alloc_entry == EntryW'(e))) begin
          owned_q[e] <= 1'b1;
        end else if (trk_quota_freed[e]) begin
          owned_q[e] <= 1'b0;
        end
      end
    end
  end

  assign owned_freed = trk_quota_freed & owned_q;

  // Reset the owners, which the freed counts compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
        owner_q[e] <= '0;
      end
    end else if (class_alloc) begin
      owner_q[pipe_quota_alloc_entry] <= alloc_class;
    end
  end

  // Count freed entries
  // The count takes two stages, per group of eight and then in total. The
  // tracker reports a free in the first cycle that the entry is free, and the
  // use drops three cycles later, which only holds a host back a little longer.
  always_comb begin
    group_freed_d = '0;
    for (int unsigned h = 0; h < Classes; h++) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        for (int unsigned b = 0; b < GroupSize; b++) begin
          if (g * GroupSize + b < HOME_ENTRIES) begin
            group_freed_d[h][g] += GroupCountW'(owned_freed[g*GroupSize+b] &&
                                                (owner_q[g*GroupSize+b] == ClassW'(h)));
          end
        end
      end
    end
  end

  always_comb begin
    freed_sum_d = '0;
    for (int unsigned h = 0; h < Classes; h++) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        freed_sum_d[h] += CountW'(group_freed_q[h][g]);
      end
    end
  end

  // Load each stage while it has counts to pass on or to clear
  assign freed_any = (owned_freed != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      sum_valid_q   <= 1'b0;
    end else begin
      group_valid_q <= freed_any;
      sum_valid_q   <= group_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_freed_q <= '0;
    end else if (freed_any || group_valid_q) begin
      group_freed_q <= group_freed_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_sum_q <= '0;
    end else if (group_valid_q || sum_valid_q) begin
      freed_sum_q <= freed_sum_d;
    end
  end

  // Share the request entries
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_cfg
    assign cfg_quota[h]   = regs_home_qos[h].tracker_quota;
    assign cfg_reserve[h] = regs_home_qos[h].tracker_reserve;
  end

  lpc_home_reserve #(
    .NUM_HOSTS         (NUM_HOSTS),
    .CAPACITY          (REQ_ENTRIES),
    .LIMIT_W           (QuotaW),
    .FREE_W            (CountW),
    .RESERVE_RESET     (reserve_reset(REQ_ENTRIES - BG_ENTRIES, NUM_HOSTS)),
    .BACKGROUND_RESERVE(BG_ENTRIES)
  ) u_reserve (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_quota      (cfg_quota),
    .cfg_reserve    (cfg_reserve),
    .unit_take      (arb_quota_take),
    .unit_free      (freed_sum_q[NUM_HOSTS-1:0]),
    .background_take(arb_quota_bg_take),
    .background_free(freed_sum_q[NUM_HOSTS]),
    .reserve_full   (quota_arb_full),
    .background_full(quota_arb_bg_full)
  );

  // Unused read-buffer limits
  logic unused_quota_cfg;
  assign unused_quota_cfg = ^{regs_home_qos[NUM_HOSTS-1].rbuf_quota,
                              regs_home_qos[NUM_HOSTS-1].rbuf_reserve,
                              regs_home_qos[NUM_HOSTS-1].weight};

endmodule
