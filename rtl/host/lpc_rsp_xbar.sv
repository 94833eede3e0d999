// Response crossbar, homes to host ports

module lpc_rsp_xbar
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4,
  parameter int unsigned NUM_MEDIA = 8
) (
  input logic clk,
  input logic rst_n,

  // Responses and BIREQs from the homes
  input  logic       [NUM_MEDIA-1:0]                home_xbar_ndr_valid,
  input  ndr_msg_t   [NUM_MEDIA-1:0]                home_xbar_ndr,
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_ndr_ready,
  input  logic       [NUM_MEDIA-1:0]                home_xbar_drs_valid,
  input  drs_msg_t   [NUM_MEDIA-1:0]                home_xbar_drs,
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_drs_ready,
  input  logic       [NUM_MEDIA-1:0]                home_xbar_bireq_valid,
  input  bireq_msg_t [NUM_MEDIA-1:0]                home_xbar_bireq,
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_bireq_ready,

  // Heads toward the host ports
  output logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_ndr_valid,
  output ndr_msg_t   [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_ndr,
  input  logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] port_xbar_ndr_pop,
  output logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_drs_valid,
  output drs_msg_t   [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_drs,
  input  logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] port_xbar_drs_pop,
  output logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_bireq_valid,
  output bireq_msg_t [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_bireq,
  input  logic       [NUM_HOSTS-1:0][NUM_MEDIA-1:0] port_xbar_bireq_pop
);

  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] column_ndr_valid;
  ndr_msg_t   [NUM_MEDIA-1:0][NUM_HOSTS-1:0] column_ndr;
  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] column_ndr_pop;
  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] column_drs_valid;
  drs_msg_t   [NUM_MEDIA-1:0][NUM_HOSTS-1:0] column_drs;
  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] column_drs_pop;
  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] column_bireq_valid;
  bireq_msg_t [NUM_MEDIA-1:0][NUM_HOSTS-1:0] column_bireq;
  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] column_bireq_pop;

  // One column per home
  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home
    lpc_rsp_xbar_column #(
      .NUM_HOSTS(NUM_HOSTS)
    ) u_column (
      .clk                  (clk),
      .rst_n                (rst_n),
      .home_xbar_ndr_valid  (home_xbar_ndr_valid[m]),
      .home_xbar_ndr        (home_xbar_ndr[m]),
      .xbar_home_ndr_ready  (xbar_home_ndr_ready[m]),
      .home_xbar_drs_valid  (home_xbar_drs_valid[m]),
      .home_xbar_drs        (home_xbar_drs[m]),
      .xbar_home_drs_ready  (xbar_home_drs_ready[m]),
      .home_xbar_bireq_valid(home_xbar_bireq_valid[m]),
      .home_xbar_bireq      (home_xbar_bireq[m]),
      .xbar_home_bireq_ready(xbar_home_bireq_ready[m]),
      .xbar_port_ndr_valid  (column_ndr_valid[m]),
      .xbar_port_ndr        (column_ndr[m]),
      .port_xbar_ndr_pop    (column_ndr_pop[m]),
      .xbar_port_drs_valid  (column_drs_valid[m]),
      .xbar_port_drs        (column_drs[m]),
      .port_xbar_drs_pop    (column_drs_pop[m]),
      .xbar_port_bireq_valid(column_bireq_valid[m]),
      .xbar_port_bireq      (column_bireq[m]),
      .port_xbar_bireq_pop  (column_bireq_pop[m])
    );

    // Present the heads by host
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      assign xbar_port_ndr_valid[h][m]   = column_ndr_valid[m][h];
      assign xbar_port_ndr[h][m]         = column_ndr[m][h];
      assign column_ndr_pop[m][h]        = port_xbar_ndr_pop[h][m];
      assign xbar_port_drs_valid[h][m]   = column_drs_valid[m][h];
      assign xbar_port_drs[h][m]         = column_drs[m][h];
      assign column_drs_pop[m][h]        = port_xbar_drs_pop[h][m];
      assign xbar_port_bireq_valid[h][m] = column_bireq_valid[m][h];
      assign xbar_port_bireq[h][m]       = column_bireq[m][h];
      assign column_bireq_pop[m][h]      = port_xbar_bireq_pop[h][m];
    end
  end

endmodule
