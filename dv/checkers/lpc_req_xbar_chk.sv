// Request crossbar checker

module lpc_req_xbar_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4,
  parameter int unsigned NUM_MEDIA = 8
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic     [NUM_HOSTS-1:0]                  dec_xbar_req_valid,
  input dec_req_t [NUM_HOSTS-1:0]                  dec_xbar_req,
  input logic     [NUM_MEDIA-1:0][NUM_HOSTS-1:0]   xbar_home_req_valid,
  input dec_req_t [NUM_MEDIA-1:0][NUM_HOSTS-1:0]   xbar_home_req,
  input logic     [NUM_MEDIA-1:0][NUM_HOSTS-1:0]   home_xbar_req_pop,
  input logic     [NUM_MEDIA-1:0][NUM_HOSTS-1:0]   xbar_home_birsp_valid,
  input logic     [NUM_MEDIA-1:0][NUM_HOSTS-1:0]   home_xbar_birsp_pop
);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_req_home : assert property (@(posedge clk) disable iff (!rst_n)
      dec_xbar_req_valid[h] |-> (32'(dec_xbar_req[h].home) < NUM_MEDIA &&
                                 32'(dec_xbar_req[h].host) == h))
    else $error("%m: request of host %0d for home %0d", dec_xbar_req[h].host,
                dec_xbar_req[h].home);

    for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home
      // Pop only present heads
      a_req_pop : assert property (@(posedge clk) disable iff (!rst_n)
        home_xbar_req_pop[m][h] |-> xbar_home_req_valid[m][h])
      else $error("%m: home %0d popped an empty request head of host %0d", m, h);

      a_birsp_pop : assert property (@(posedge clk) disable iff (!rst_n)
        home_xbar_birsp_pop[m][h] |-> xbar_home_birsp_valid[m][h])
      else $error("%m: home %0d popped an empty BIRSP head of host %0d", m, h);

      a_head_route : assert property (@(posedge clk) disable iff (!rst_n)
        xbar_home_req_valid[m][h] |-> (32'(xbar_home_req[m][h].home) == m &&
                                       32'(xbar_home_req[m][h].host) == h))
      else $error("%m: head at (%0d, %0d) routed wrongly", m, h);
    end
  end

endmodule
