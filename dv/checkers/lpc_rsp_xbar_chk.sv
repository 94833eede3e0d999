// Response crossbar checker

module lpc_rsp_xbar_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4,
  parameter int unsigned NUM_MEDIA = 8
) (
  input logic                                       clk,
  input logic                                       rst_n,
  input logic       [NUM_MEDIA-1:0]                 home_xbar_ndr_valid,
  input ndr_msg_t   [NUM_MEDIA-1:0]                 home_xbar_ndr,
  input logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0]  xbar_home_ndr_ready,
  input logic       [NUM_MEDIA-1:0]                 home_xbar_drs_valid,
  input drs_msg_t   [NUM_MEDIA-1:0]                 home_xbar_drs,
  input logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0]  xbar_home_drs_ready,
  input logic       [NUM_MEDIA-1:0]                 home_xbar_bireq_valid,
  input bireq_msg_t [NUM_MEDIA-1:0]                 home_xbar_bireq,
  input logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0]  xbar_home_bireq_ready
);

  logic [NUM_MEDIA-1:0][MaxHosts-1:0] ndr_ready_ext;
  logic [NUM_MEDIA-1:0][MaxHosts-1:0] drs_ready_ext;
  logic [NUM_MEDIA-1:0][MaxHosts-1:0] bireq_ready_ext;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      ndr_ready_ext[m]   = MaxHosts'(xbar_home_ndr_ready[m]);
      drs_ready_ext[m]   = MaxHosts'(xbar_home_drs_ready[m]);
      bireq_ready_ext[m] = MaxHosts'(xbar_home_bireq_ready[m]);
    end
  end

  // Send to ready hosts
  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home
    a_ndr_ready : assert property (@(posedge clk) disable iff (!rst_n)
      home_xbar_ndr_valid[m] |-> ndr_ready_ext[m][home_xbar_ndr[m].host])
    else $error("%m: home %0d sent an NDR to host %0d without room", m, home_xbar_ndr[m].host);

    a_drs_ready : assert property (@(posedge clk) disable iff (!rst_n)
      home_xbar_drs_valid[m] |-> drs_ready_ext[m][home_xbar_drs[m].host])
    else $error("%m: home %0d sent a DRS to host %0d without room", m, home_xbar_drs[m].host);

    a_bireq_ready : assert property (@(posedge clk) disable iff (!rst_n)
      home_xbar_bireq_valid[m] |-> (bireq_ready_ext[m][home_xbar_bireq[m].host] &&
                                    32'(home_xbar_bireq[m].home) == m))
    else $error("%m: home %0d sent a BIREQ to host %0d without room", m,
                home_xbar_bireq[m].host);
  end

endmodule
