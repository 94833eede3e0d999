// Tracker free-entry count

module lpc_tracker_count
  import lpc_pkg::*;
#(
  parameter  int unsigned HOME_ENTRIES = 68,
  parameter  int unsigned REQ_ENTRIES  = 64,
  localparam int unsigned HomeEntries  = HOME_ENTRIES,
  localparam int unsigned ReqEntries   = REQ_ENTRIES,
  localparam int unsigned CountW       = $clog2(HOME_ENTRIES + 1)
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic [HomeEntries-1:0] free_req_vec,
  output logic [     CountW-1:0] trk_arb_free_count
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (HomeEntries + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupCountW = $clog2(GroupSize + 1);

  logic [GroupCountW-1:0] group_count_q[Groups];
  logic [     CountW-1:0] free_count_q;
  logic [     CountW-1:0] free_count_d;

  // Count free entries per group
  // The total is a second stage, so the count is two cycles behind the state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        group_count_q[g] <= GroupCountW'((ReqEntries <= g * GroupSize) ? 0 :
                                         (ReqEntries - g * GroupSize < GroupSize) ?
                                         ReqEntries - g * GroupSize : GroupSize);
      end
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        logic [GroupCountW-1:0] count;
        count = '0;
        for (int unsigned b = 0; b < GroupSize; b++) begin
          if (g * GroupSize + b < HomeEntries) begin
            count += GroupCountW'(free_req_vec[g*GroupSize+b]);
          end
        end
        group_count_q[g] <= count;
      end
    end
  end

  // Add the groups in a tree
  always_comb begin
    logic [CountW-1:0] sums[Groups];
    for (int unsigned g = 0; g < Groups; g++) begin
      sums[g] = CountW'(group_count_q[g]);
    end
    for (int unsigned step = 1; step < Groups; step = step * 2) begin
      for (int unsigned g = 0; g + step < Groups; g = g + 2 * step) begin
        sums[g] = sums[g] + sums[g+step];
      end
    end
    free_count_d = sums[0];
  end

  // Register the total
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= CountW'(ReqEntries);
    end else begin
      free_count_q <= free_count_d;
    end
  end

  assign trk_arb_free_count = free_count_q;

endmodule
