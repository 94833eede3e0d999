// Response crossbar column, one home to every host

module lpc_rsp_xbar_column
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS = 4
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       home_xbar_ndr_valid,
  input  ndr_msg_t                   home_xbar_ndr,
  output logic       [NUM_HOSTS-1:0] xbar_home_ndr_ready,
  input  logic                       home_xbar_drs_valid,
  input  drs_msg_t                   home_xbar_drs,
  output logic       [NUM_HOSTS-1:0] xbar_home_drs_ready,
  input  logic                       home_xbar_bireq_valid,
  input  bireq_msg_t                 home_xbar_bireq,
  output logic       [NUM_HOSTS-1:0] xbar_home_bireq_ready,
  output logic       [NUM_HOSTS-1:0] xbar_port_ndr_valid,
  output ndr_msg_t   [NUM_HOSTS-1:0] xbar_port_ndr,
  input  logic       [NUM_HOSTS-1:0] port_xbar_ndr_pop,
  output logic       [NUM_HOSTS-1:0] xbar_port_drs_valid,
  output drs_msg_t   [NUM_HOSTS-1:0] xbar_port_drs,
  input  logic       [NUM_HOSTS-1:0] port_xbar_drs_pop,
  output logic       [NUM_HOSTS-1:0] xbar_port_bireq_valid,
  output bireq_msg_t [NUM_HOSTS-1:0] xbar_port_bireq,
  input  logic       [NUM_HOSTS-1:0] port_xbar_bireq_pop
);

  // Simulate apart from the parent to keep the generated code short
  /*verilator no_inline_module*/

  // Two entries keep one host at full rate with a registered ready
  localparam int unsigned RspDepth = 2;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    // Queue NDRs for host h
    lpc_xbar_queue #(
      .WIDTH($bits(ndr_msg_t)),
      .DEPTH(RspDepth)
    ) u_ndr_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (home_xbar_ndr_valid && (home_xbar_ndr.host == HostW'(h))),
      .push_data (home_xbar_ndr),
      .pop       (port_xbar_ndr_pop[h]),
      .head_valid(xbar_port_ndr_valid[h]),
      .head      (xbar_port_ndr[h]),
      .room      (xbar_home_ndr_ready[h])
    );

    // Queue DRSs for host h
    lpc_xbar_queue #(
      .WIDTH    ($bits(drs_msg_t)),
      .DEPTH    (RspDepth),
      .PAYLOAD_W(DataW)
    ) u_drs_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (home_xbar_drs_valid && (home_xbar_drs.host == HostW'(h))),
      .push_data (home_xbar_drs),
      .pop       (port_xbar_drs_pop[h]),
      .head_valid(xbar_port_drs_valid[h]),
      .head      (xbar_port_drs[h]),
      .room      (xbar_home_drs_ready[h])
    );

    // Queue BIREQs for host h
    lpc_xbar_queue #(
      .WIDTH($bits(bireq_msg_t)),
      .DEPTH(RspDepth)
    ) u_bireq_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (home_xbar_bireq_valid && (home_xbar_bireq.host == HostW'(h))),
      .push_data (home_xbar_bireq),
      .pop       (port_xbar_bireq_pop[h]),
      .head_valid(xbar_port_bireq_valid[h]),
      .head      (xbar_port_bireq[h]),
      .room      (xbar_home_bireq_ready[h])
    );
  end

endmodule
