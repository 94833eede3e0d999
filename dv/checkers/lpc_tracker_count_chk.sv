// Tracker free-count checker

module lpc_tracker_count_chk #(
  parameter  int unsigned HOME_ENTRIES = 68,
  parameter  int unsigned REQ_ENTRIES  = 64,
  localparam int unsigned CountW       = $clog2(HOME_ENTRIES + 1)
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [HOME_ENTRIES-1:0] free_req_vec,
  input logic [      CountW-1:0] trk_arb_free_count
);

  logic [CountW-1:0] free_now;

  // Count free request entries
  always_comb begin
    free_now = '0;
    for (int unsigned e = 0; e < HOME_ENTRIES; e++) begin
      free_now += CountW'(free_req_vec[e]);
    end
  end

  // Request entries only
  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) trk_arb_free_count <= CountW'(REQ_ENTRIES))
  else $error("%m: free count %0d above the %0d request entries", trk_arb_free_count, REQ_ENTRIES);

  a_eviction_not_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_req_vec >> REQ_ENTRIES) == '0)
  else $error("%m: an eviction entry is offered as a free request entry");

  // Two cycles behind the state
  a_count_lag :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 trk_arb_free_count == $past(free_now, 2))
  else $error("%m: free count %0d is not the count of two cycles before", trk_arb_free_count);

endmodule
