// Request crossbar, host side to homes

module lpc_req_xbar
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS  = 4,
  parameter int unsigned NUM_MEDIA  = 8,
  parameter int unsigned XBAR_DEPTH = 2
) (
  input logic clk,
  input logic rst_n,

  // Decoded requests
  input  logic     [NUM_HOSTS-1:0]                dec_xbar_req_valid,
  input  dec_req_t [NUM_HOSTS-1:0]                dec_xbar_req,
  output logic     [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_dec_req_full,

  // BIRSPs from the host ports
  input  logic       [NUM_HOSTS-1:0]                port_xbar_birsp_valid,
  input  birsp_msg_t [NUM_HOSTS-1:0]                port_xbar_birsp,
  output logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_birsp_full,

  // Heads toward the homes
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_req_valid,
  output dec_req_t   [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_req,
  input  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] home_xbar_req_pop,
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_birsp_valid,
  output birsp_msg_t [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_birsp,
  input  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] home_xbar_birsp_pop
);

  logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] row_req_valid;
  dec_req_t   [NUM_HOSTS-1:0][NUM_MEDIA-1:0] row_req;
  logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] row_req_pop;
  logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] row_birsp_valid;
  birsp_msg_t [NUM_HOSTS-1:0][NUM_MEDIA-1:0] row_birsp;
  logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] row_birsp_pop;

  // One row per host
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    lpc_req_xbar_row #(
      .NUM_MEDIA (NUM_MEDIA),
      .XBAR_DEPTH(XBAR_DEPTH)
    ) u_row (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dec_xbar_req_valid   (dec_xbar_req_valid[h]),
      .dec_xbar_req         (dec_xbar_req[h]),
      .xbar_dec_req_full    (xbar_dec_req_full[h]),
      .port_xbar_birsp_valid(port_xbar_birsp_valid[h]),
      .port_xbar_birsp      (port_xbar_birsp[h]),
      .xbar_port_birsp_full (xbar_port_birsp_full[h]),
      .xbar_home_req_valid  (row_req_valid[h]),
      .xbar_home_req        (row_req[h]),
      .home_xbar_req_pop    (row_req_pop[h]),
      .xbar_home_birsp_valid(row_birsp_valid[h]),
      .xbar_home_birsp      (row_birsp[h]),
      .home_xbar_birsp_pop  (row_birsp_pop[h])
    );

    // Present the heads by home
    for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home
      assign xbar_home_req_valid[m][h]   = row_req_valid[h][m];
      assign xbar_home_req[m][h]         = row_req[h][m];
      assign row_req_pop[h][m]           = home_xbar_req_pop[m][h];
      assign xbar_home_birsp_valid[m][h] = row_birsp_valid[h][m];
      assign xbar_home_birsp[m][h]       = row_birsp[h][m];
      assign row_birsp_pop[h][m]         = home_xbar_birsp_pop[m][h];
    end
  end

endmodule
