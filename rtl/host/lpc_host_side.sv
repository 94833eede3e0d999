// Host side: ports, decoders and crossbars

module lpc_host_side
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 4,
  parameter int unsigned NUM_MEDIA       = 8,
  parameter int unsigned NUM_DECODERS    = 8,
  parameter int unsigned MEDIA_EXTENTS   = 256,
  parameter int unsigned EXTENT_SHIFT    = 28,
  parameter int unsigned REQ_CREDITS     = 16,
  parameter int unsigned XBAR_DEPTH      = 2,
  parameter bit          FEATURE_QOS_REG = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // Host REQ
  input  logic      [NUM_HOSTS-1:0] host_req_valid,
  input  host_req_t [NUM_HOSTS-1:0] host_req,
  output logic      [NUM_HOSTS-1:0] host_req_credit,

  // Host NDR
  output logic      [NUM_HOSTS-1:0] host_ndr_valid,
  output host_ndr_t [NUM_HOSTS-1:0] host_ndr,
  input  logic      [NUM_HOSTS-1:0] host_ndr_credit,

  // Host DRS
  output logic      [NUM_HOSTS-1:0] host_drs_valid,
  output host_drs_t [NUM_HOSTS-1:0] host_drs,
  input  logic      [NUM_HOSTS-1:0] host_drs_credit,

  // Host BIREQ
  output logic        [NUM_HOSTS-1:0] host_bireq_valid,
  output host_bireq_t [NUM_HOSTS-1:0] host_bireq,
  input  logic        [NUM_HOSTS-1:0] host_bireq_credit,

  // Host BIRSP
  input  logic        [NUM_HOSTS-1:0] host_birsp_valid,
  input  host_birsp_t [NUM_HOSTS-1:0] host_birsp,
  output logic        [NUM_HOSTS-1:0] host_birsp_credit,

  // Homes
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_req_valid,
  output dec_req_t   [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_req,
  input  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] home_xbar_req_pop,
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_birsp_valid,
  output birsp_msg_t [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_birsp,
  input  logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] home_xbar_birsp_pop,
  input  logic       [NUM_MEDIA-1:0]                home_xbar_ndr_valid,
  input  ndr_msg_t   [NUM_MEDIA-1:0]                home_xbar_ndr,
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_ndr_ready,
  input  logic       [NUM_MEDIA-1:0]                home_xbar_drs_valid,
  input  drs_msg_t   [NUM_MEDIA-1:0]                home_xbar_drs,
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_drs_ready,
  input  logic       [NUM_MEDIA-1:0]                home_xbar_bireq_valid,
  input  bireq_msg_t [NUM_MEDIA-1:0]                home_xbar_bireq,
  output logic       [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_bireq_ready,

  // Configuration and error records
  input  logic                        cap_port_init_done,
  input  logic        [NUM_HOSTS-1:0] regs_dec_cfg_valid,
  input  dec_cfg_t    [NUM_HOSTS-1:0] regs_dec_cfg,
  output logic        [NUM_HOSTS-1:0] dec_regs_cfg_done,
  output dec_status_e [NUM_HOSTS-1:0] dec_regs_cfg_status,
  output logic        [NUM_HOSTS-1:0] port_ras_err_valid,
  output err_rec_t    [NUM_HOSTS-1:0] port_ras_err,
  output logic        [NUM_HOSTS-1:0] dec_ras_err_valid,
  output err_rec_t    [NUM_HOSTS-1:0] dec_ras_err,

  // Token-bucket regulator settings
  input qos_reg_cfg_t [NUM_HOSTS-1:0] regs_host_reg
);

  // Port to decode
  logic        [NUM_HOSTS-1:0]                port_dec_req_valid;
  host_req_t   [NUM_HOSTS-1:0]                port_dec_req;
  logic        [NUM_HOSTS-1:0]                dec_port_req_ready;
  logic        [NUM_HOSTS-1:0]                dec_port_ndr_valid;
  logic        [NUM_HOSTS-1:0]                dec_port_drs_valid;
  logic        [NUM_HOSTS-1:0][     TagW-1:0] dec_port_local_tag;
  logic        [NUM_HOSTS-1:0]                port_dec_ndr_ready;
  logic        [NUM_HOSTS-1:0]                port_dec_drs_ready;
  logic        [NUM_HOSTS-1:0]                port_dec_bireq_valid;
  bireq_msg_t  [NUM_HOSTS-1:0]                port_dec_bireq;
  logic        [NUM_HOSTS-1:0]                dec_port_bireq_ready;
  logic        [NUM_HOSTS-1:0]                dec_port_bireq_valid;
  host_bireq_t [NUM_HOSTS-1:0]                dec_port_bireq;
  logic        [NUM_HOSTS-1:0]                port_dec_bireq_ready;
  logic        [NUM_HOSTS-1:0]                dec_port_birsp_valid;
  birsp_msg_t  [NUM_HOSTS-1:0]                dec_port_birsp;
  logic        [NUM_HOSTS-1:0]                port_dec_birsp_ready;

  // Decoders to crossbars
  logic        [NUM_HOSTS-1:0]                dec_xbar_req_valid;
  dec_req_t    [NUM_HOSTS-1:0]                dec_xbar_req;
  logic        [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_dec_req_full;
  logic        [NUM_HOSTS-1:0]                port_xbar_birsp_valid;
  birsp_msg_t  [NUM_HOSTS-1:0]                port_xbar_birsp;
  logic        [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_birsp_full;
  logic        [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_ndr_valid;
  ndr_msg_t    [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_ndr;
  logic        [NUM_HOSTS-1:0][NUM_MEDIA-1:0] port_xbar_ndr_pop;
  logic        [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_drs_valid;
  drs_msg_t    [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_drs;
  logic        [NUM_HOSTS-1:0][NUM_MEDIA-1:0] port_xbar_drs_pop;
  logic        [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_bireq_valid;
  bireq_msg_t  [NUM_HOSTS-1:0][NUM_MEDIA-1:0] xbar_port_bireq;
  logic        [NUM_HOSTS-1:0][NUM_MEDIA-1:0] port_xbar_bireq_pop;

  // Regulator hooks
  localparam int unsigned ReqCountW = $clog2(REQ_CREDITS + 1);

  logic [NUM_HOSTS-1:0]                reg_port_allow;
  logic [NUM_HOSTS-1:0][    LoadW-1:0] reg_port_load;
  logic [NUM_HOSTS-1:0][ReqCountW-1:0] port_reg_owed;

  // Regulate REQ credits per host
  if (FEATURE_QOS_REG) begin : g_regulator
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_per_host
      lpc_qos_regulator #(
        .REQ_CREDITS(REQ_CREDITS)
      ) u_regulator (
        .clk            (clk),
        .rst_n          (rst_n),
        .regs_reg_cfg   (regs_host_reg[h]),
        .port_reg_owed  (port_reg_owed[h]),
        .port_reg_credit(host_req_credit[h]),
        .reg_port_allow (reg_port_allow[h]),
        .reg_port_load  (reg_port_load[h])
      );
    end
  end else begin : g_no_regulator
    assign reg_port_allow = '1;
    assign reg_port_load  = '0;

    // Unused without regulators
    logic unused_regulator;
    assign unused_regulator = ^{regs_host_reg, port_reg_owed};
  end

  // Port and decoder of each host
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    lpc_host_port #(
      .NUM_MEDIA  (NUM_MEDIA),
      .REQ_CREDITS(REQ_CREDITS)
    ) u_port (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_id              (HostW'(h)),
      .cap_port_init_done   (cap_port_init_done),
      .regs_port_load       (reg_port_load[h]),
      .reg_port_allow       (reg_port_allow[h]),
      .port_reg_owed        (port_reg_owed[h]),
      .host_req_valid       (host_req_valid[h]),
      .host_req             (host_req[h]),
      .host_req_credit      (host_req_credit[h]),
      .host_ndr_valid       (host_ndr_valid[h]),
      .host_ndr             (host_ndr[h]),
      .host_ndr_credit      (host_ndr_credit[h]),
      .host_drs_valid       (host_drs_valid[h]),
      .host_drs             (host_drs[h]),
      .host_drs_credit      (host_drs_credit[h]),
      .host_bireq_valid     (host_bireq_valid[h]),
      .host_bireq           (host_bireq[h]),
      .host_bireq_credit    (host_bireq_credit[h]),
      .host_birsp_valid     (host_birsp_valid[h]),
      .host_birsp           (host_birsp[h]),
      .host_birsp_credit    (host_birsp_credit[h]),
      .port_dec_req_valid   (port_dec_req_valid[h]),
      .port_dec_req         (port_dec_req[h]),
      .dec_port_req_ready   (dec_port_req_ready[h]),
      .dec_port_ndr_valid   (dec_port_ndr_valid[h]),
      .dec_port_drs_valid   (dec_port_drs_valid[h]),
      .dec_port_local_tag   (dec_port_local_tag[h]),
      .port_dec_ndr_ready   (port_dec_ndr_ready[h]),
      .port_dec_drs_ready   (port_dec_drs_ready[h]),
      .xbar_port_ndr_valid  (xbar_port_ndr_valid[h]),
      .xbar_port_ndr        (xbar_port_ndr[h]),
      .port_xbar_ndr_pop    (port_xbar_ndr_pop[h]),
      .xbar_port_drs_valid  (xbar_port_drs_valid[h]),
      .xbar_port_drs        (xbar_port_drs[h]),
      .port_xbar_drs_pop    (port_xbar_drs_pop[h]),
      .xbar_port_bireq_valid(xbar_port_bireq_valid[h]),
      .xbar_port_bireq      (xbar_port_bireq[h]),
      .port_xbar_bireq_pop  (port_xbar_bireq_pop[h]),
      .port_dec_bireq_valid (port_dec_bireq_valid[h]),
      .port_dec_bireq       (port_dec_bireq[h]),
      .dec_port_bireq_ready (dec_port_bireq_ready[h]),
      .dec_port_bireq_valid (dec_port_bireq_valid[h]),
      .dec_port_bireq       (dec_port_bireq[h]),
      .port_dec_bireq_ready (port_dec_bireq_ready[h]),
      .dec_port_birsp_valid (dec_port_birsp_valid[h]),
      .dec_port_birsp       (dec_port_birsp[h]),
      .port_dec_birsp_ready (port_dec_birsp_ready[h]),
      .port_xbar_birsp_valid(port_xbar_birsp_valid[h]),
      .port_xbar_birsp      (port_xbar_birsp[h]),
      .xbar_port_birsp_full (xbar_port_birsp_full[h]),
      .port_ras_err_valid   (port_ras_err_valid[h]),
      .port_ras_err         (port_ras_err[h])
    );

    lpc_addr_decode #(
      .NUM_MEDIA    (NUM_MEDIA),
      .NUM_DECODERS (NUM_DECODERS),
      .MEDIA_EXTENTS(MEDIA_EXTENTS),
      .EXTENT_SHIFT (EXTENT_SHIFT)
    ) u_decode (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_id             (HostW'(h)),
      .regs_dec_cfg_valid  (regs_dec_cfg_valid[h]),
      .regs_dec_cfg        (regs_dec_cfg[h]),
      .dec_regs_cfg_done   (dec_regs_cfg_done[h]),
      .dec_regs_cfg_status (dec_regs_cfg_status[h]),
      .port_dec_req_valid  (port_dec_req_valid[h]),
      .port_dec_req        (port_dec_req[h]),
      .dec_port_req_ready  (dec_port_req_ready[h]),
      .dec_xbar_req_valid  (dec_xbar_req_valid[h]),
      .dec_xbar_req        (dec_xbar_req[h]),
      .xbar_dec_req_full   (xbar_dec_req_full[h]),
      .dec_port_ndr_valid  (dec_port_ndr_valid[h]),
      .dec_port_drs_valid  (dec_port_drs_valid[h]),
      .dec_port_local_tag  (dec_port_local_tag[h]),
      .port_dec_ndr_ready  (port_dec_ndr_ready[h]),
      .port_dec_drs_ready  (port_dec_drs_ready[h]),
      .port_dec_bireq_valid(port_dec_bireq_valid[h]),
      .port_dec_bireq      (port_dec_bireq[h]),
      .dec_port_bireq_ready(dec_port_bireq_ready[h]),
      .dec_port_bireq_valid(dec_port_bireq_valid[h]),
      .dec_port_bireq      (dec_port_bireq[h]),
      .port_dec_bireq_ready(port_dec_bireq_ready[h]),
      .dec_port_birsp_valid(dec_port_birsp_valid[h]),
      .dec_port_birsp      (dec_port_birsp[h]),
      .port_dec_birsp_ready(port_dec_birsp_ready[h]),
      .dec_ras_err_valid   (dec_ras_err_valid[h]),
      .dec_ras_err         (dec_ras_err[h])
    );
  end

  // Request crossbar
  lpc_req_xbar #(
    .NUM_HOSTS (NUM_HOSTS),
    .NUM_MEDIA (NUM_MEDIA),
    .XBAR_DEPTH(XBAR_DEPTH)
  ) u_req_xbar (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dec_xbar_req_valid   (dec_xbar_req_valid),
    .dec_xbar_req         (dec_xbar_req),
    .xbar_dec_req_full    (xbar_dec_req_full),
    .port_xbar_birsp_valid(port_xbar_birsp_valid),
    .port_xbar_birsp      (port_xbar_birsp),
    .xbar_port_birsp_full (xbar_port_birsp_full),
    .xbar_home_req_valid  (xbar_home_req_valid),
    .xbar_home_req        (xbar_home_req),
    .home_xbar_req_pop    (home_xbar_req_pop),
    .xbar_home_birsp_valid(xbar_home_birsp_valid),
    .xbar_home_birsp      (xbar_home_birsp),
    .home_xbar_birsp_pop  (home_xbar_birsp_pop)
  );

  // Response crossbar
  lpc_rsp_xbar #(
    .NUM_HOSTS(NUM_HOSTS),
    .NUM_MEDIA(NUM_MEDIA)
  ) u_rsp_xbar (
    .clk                  (clk),
    .rst_n                (rst_n),
    .home_xbar_ndr_valid  (home_xbar_ndr_valid),
    .home_xbar_ndr        (home_xbar_ndr),
    .xbar_home_ndr_ready  (xbar_home_ndr_ready),
    .home_xbar_drs_valid  (home_xbar_drs_valid),
    .home_xbar_drs        (home_xbar_drs),
    .xbar_home_drs_ready  (xbar_home_drs_ready),
    .home_xbar_bireq_valid(home_xbar_bireq_valid),
    .home_xbar_bireq      (home_xbar_bireq),
    .xbar_home_bireq_ready(xbar_home_bireq_ready),
    .xbar_port_ndr_valid  (xbar_port_ndr_valid),
    .xbar_port_ndr        (xbar_port_ndr),
    .port_xbar_ndr_pop    (port_xbar_ndr_pop),
    .xbar_port_drs_valid  (xbar_port_drs_valid),
    .xbar_port_drs        (xbar_port_drs),
    .port_xbar_drs_pop    (port_xbar_drs_pop),
    .xbar_port_bireq_valid(xbar_port_bireq_valid),
    .xbar_port_bireq      (xbar_port_bireq),
    .port_xbar_bireq_pop  (port_xbar_bireq_pop)
  );

endmodule
