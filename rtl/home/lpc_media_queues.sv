// Weighted media queues

module lpc_media_queues
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS    = 4,
  parameter  int unsigned HOME_ENTRIES = 64,
  localparam int unsigned ClassW       = $clog2(NUM_HOSTS + 1),
  localparam int unsigned EntryW       = $clog2(HOME_ENTRIES)
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic [NUM_HOSTS-1:0][WeightW-1:0] regs_home_weight,
  input  logic [NUM_HOSTS-1:0]              host_ready,
  input  logic                              push_valid,
  input  logic [   ClassW-1:0]              push_class,
  input  logic [   EntryW-1:0]              push_entry,
  output logic                              pick_valid,
  output logic [   EntryW-1:0]              pick_entry,
  output logic                              pick_background,
  input  logic                              pick_take,
  input  logic                              bypass_take,
  input  logic [   ClassW-1:0]              bypass_class,
  output logic                              empty
);

  localparam int unsigned HostIndexW = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int unsigned PickLimit = 32;
  localparam int unsigned PickW = $clog2(PickLimit);
  localparam int unsigned RunW = WeightW;

  logic [   NUM_HOSTS:0] nonempty;
  logic [ NUM_HOSTS-1:0] host_req;
  logic                  background_req;
  logic [    ClassW-1:0] pick_class;
  logic [HostIndexW-1:0] pick_host;
  logic [HostIndexW-1:0] rr_index;
  logic [ NUM_HOSTS-1:0] above_last;
  logic [ NUM_HOSTS-1:0] rr_req;
  logic [ NUM_HOSTS-1:0] rr_grant;
  logic                  grant_take;
  logic [HostIndexW-1:0] grant_host;
  logic                  bypass_host;
  logic [HostIndexW-1:0] last_host_q;
  logic [      RunW-1:0] run_q;
  logic [      RunW-1:0] last_weight;
  logic                  stay;
  logic                  host_pick;
  logic                  background_urgent_q;
  logic [     PickW-1:0] background_passed_q;

  // Mask hosts not ready
  assign host_req       = nonempty[NUM_HOSTS-1:0] & host_ready;
  assign background_req = nonempty[NUM_HOSTS];
  assign empty          = (nonempty == '0);
  assign pick_valid     = (host_req != '0) || background_req;

  // Queue storage
  lpc_linked_fifos #(
    .KEYS (NUM_HOSTS + 1),
    .NODES(HOME_ENTRIES)
  ) u_lists (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_key  (push_class),
    .push_node (push_entry),
    .pop_valid (pick_take),
    .pop_key   (pick_class),
    .pop_node  (pick_entry),
    .nonempty  (nonempty)
  );

  // Keep the last host
  assign last_weight = (regs_home_weight[last_host_q] == '0) ? RunW'(1)
                                                             : regs_home_weight[last_host_q];
  assign stay = host_req[last_host_q] && (run_q < last_weight);

  // Else take the next host
  always_comb begin
    above_last = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      above_last[h] = (HostIndexW'(h) > last_host_q);
    end
  end

  assign rr_req   = ((host_req & above_last) != '0) ? (host_req & above_last) : host_req;
  assign rr_grant = rr_req & (~rr_req + 1'b1);

  always_comb begin
    rr_index = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      rr_index = rr_index | (rr_grant[h] ? HostIndexW'(h) : '0);
    end
  end

  // Rank the background head
  // Background ranks below hosts until 32 host picks have passed it.
  assign pick_background = background_urgent_q || (host_req == '0);
  assign pick_host       = stay ? last_host_q : rr_index;
  assign pick_class      = pick_background ? ClassW'(NUM_HOSTS) : ClassW'(pick_host);

  // Track weight runs
  // An op that bypassed the queues counts as a grant.
  assign bypass_host     = bypass_take && (bypass_class != ClassW'(NUM_HOSTS));
  assign grant_take      = (pick_take && !pick_background) || bypass_host;
  assign grant_host      = bypass_host ? HostIndexW'(bypass_class) : pick_host;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_host_q <= '0;
      run_q       <= '0;
    end else if (grant_take) begin
      if ((grant_host == last_host_q) && (run_q < last_weight)) begin
        run_q <= run_q + 1'b1;
      end else begin
        last_host_q <= grant_host;
        run_q       <= RunW'(1);
      end
    end
  end

  // Count the host picks that pass the background head
  // Picks are AR or AW register loads, never cycles, so a port that accepts
  // rarely still gives the hosts 32 picks for every urgent background op.
  assign host_pick = pick_take && !pick_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background_passed_q <= '0;
      background_urgent_q <= 1'b0;
    end else if (!background_req || (pick_take && pick_background)) begin
      background_passed_q <= '0;
      background_urgent_q <= 1'b0;
    end else if (host_pick && !background_urgent_q) begin
      background_passed_q <= background_passed_q + 1'b1;
      background_urgent_q <= (background_passed_q == PickW'(PickLimit - 1));
    end
  end

endmodule
