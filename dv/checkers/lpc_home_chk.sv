// Home slice checker

module lpc_home_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS      = 4,
  parameter int unsigned MEDIA_ID_WIDTH = 4,
  parameter int unsigned AXI_ADDR_W     = 36,
  parameter bit          FEATURE_SF     = 1'b0
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic     [     NUM_HOSTS-1:0] xbar_home_req_valid,
  input logic     [     NUM_HOSTS-1:0] home_xbar_req_pop,
  input logic     [     NUM_HOSTS-1:0] xbar_home_birsp_valid,
  input logic     [     NUM_HOSTS-1:0] home_xbar_birsp_pop,
  input logic                          home_xbar_ndr_valid,
  input ndr_msg_t                      home_xbar_ndr,
  input logic     [     NUM_HOSTS-1:0] xbar_home_ndr_ready,
  input logic                          home_xbar_drs_valid,
  input drs_msg_t                      home_xbar_drs,
  input logic     [     NUM_HOSTS-1:0] xbar_home_drs_ready,
  input logic                          home_xbar_bireq_valid,
  input logic                          cap_home_cfg_valid,
  input logic                          home_cap_cfg_ready,
  input logic                          san_home_bg_valid,
  input logic                          home_san_bg_ready,
  input logic                          pipe_arb_busy,
  input logic                          media_awvalid,
  input logic                          media_awready,
  input logic     [MEDIA_ID_WIDTH-1:0] media_awid,
  input logic     [    AXI_ADDR_W-1:0] media_awaddr,
  input logic                          media_wvalid,
  input logic                          media_wready,
  input logic     [         DataW-1:0] media_wdata,
  input logic     [         MaskW-1:0] media_wstrb,
  input logic                          media_wuser,
  input logic                          media_bvalid,
  input logic                          media_bready,
  input logic     [MEDIA_ID_WIDTH-1:0] media_bid,
  input logic                          media_arvalid,
  input logic                          media_arready,
  input logic     [MEDIA_ID_WIDTH-1:0] media_arid,
  input logic     [    AXI_ADDR_W-1:0] media_araddr,
  input logic                          media_rvalid,
  input logic                          media_rready,
  input logic     [MEDIA_ID_WIDTH-1:0] media_rid
);

  localparam int unsigned NumIds = 1 << MEDIA_ID_WIDTH;
  localparam int unsigned OutW = 12;

  logic [MaxHosts-1:0] ndr_ready_all;
  logic [MaxHosts-1:0] drs_ready_all;

  always_comb begin
    ndr_ready_all                = '0;
    drs_ready_all                = '0;
    ndr_ready_all[NUM_HOSTS-1:0] = xbar_home_ndr_ready;
    drs_ready_all[NUM_HOSTS-1:0] = xbar_home_drs_ready;
  end

  // Pops and readies answer an offered head
  a_req_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    (home_xbar_req_pop & ~xbar_home_req_valid) == '0)
  else $error("%m: request pop of an empty FIFO");

  a_req_pop_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(home_xbar_req_pop))
  else $error("%m: two request pops in one cycle");

  a_birsp_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    (home_xbar_birsp_pop & ~xbar_home_birsp_valid) == '0)
  else $error("%m: BIRSP pop of an empty FIFO");

  a_cfg_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_cap_cfg_ready |-> cap_home_cfg_valid && !pipe_arb_busy)
  else $error("%m: configuration op taken with the pipeline busy");

  a_bg_ready :
  assert property (@(posedge clk) disable iff (!rst_n) home_san_bg_ready |-> san_home_bg_valid)
  else $error("%m: background ready with no op");

  // Background ops wait a bounded time while the home has room
  a_bg_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    san_home_bg_valid && !home_san_bg_ready [*512] |-> 1'b0)
  else $error("%m: background op waited 512 cycles");

  // Responses go only to hosts with room
  a_ndr_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_xbar_ndr_valid |-> ndr_ready_all[home_xbar_ndr.host])
  else $error("%m: NDR to host %0d without room", home_xbar_ndr.host);

  a_drs_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_xbar_drs_valid |-> drs_ready_all[home_xbar_drs.host])
  else $error("%m: DRS to host %0d without room", home_xbar_drs.host);

  a_bireq_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !FEATURE_SF |-> !home_xbar_bireq_valid)
  else $error("%m: BIREQ with no back-invalidate engine");

  // AXI manager channels hold their payload until accepted
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    media_awvalid && !media_awready |=>
      media_awvalid && $stable(
    media_awid
  ) && $stable(
    media_awaddr
  ))
  else $error("%m: AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    media_wvalid && !media_wready |=>
      media_wvalid && $stable(
    media_wdata
  ) && $stable(
    media_wstrb
  ) && $stable(
    media_wuser
  ))
  else $error("%m: W changed before it was accepted");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    media_arvalid && !media_arready |=>
      media_arvalid && $stable(
    media_arid
  ) && $stable(
    media_araddr
  ))
  else $error("%m: AR changed before it was accepted");

  // Every B and R answers an outstanding request of its ID
  for (genvar i = 0; i < NumIds; i++) begin : g_id
    logic [OutW-1:0] reads_q;
    logic [OutW-1:0] writes_q;
    logic            ar_fire;
    logic            r_fire;
    logic            aw_fire;
    logic            b_fire;

    assign ar_fire = media_arvalid && media_arready && media_arid == MEDIA_ID_WIDTH'(i);
    assign r_fire  = media_rvalid && media_rready && media_rid == MEDIA_ID_WIDTH'(i);
    assign aw_fire = media_awvalid && media_awready && media_awid == MEDIA_ID_WIDTH'(i);
    assign b_fire  = media_bvalid && media_bready && media_bid == MEDIA_ID_WIDTH'(i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_q  <= '0;
        writes_q <= '0;
      end else begin
        reads_q  <= reads_q + OutW'(ar_fire) - OutW'(r_fire);
        writes_q <= writes_q + OutW'(aw_fire) - OutW'(b_fire);
      end
    end

    a_r_known :
    assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> reads_q != '0)
    else $error("%m: R for ID %0d with no read outstanding", i);

    a_b_known :
    assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> writes_q != '0)
    else $error("%m: B for ID %0d with no write outstanding", i);
  end

endmodule
