// Home slice checker

module lpc_home_chk
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS      = 4,
  parameter int unsigned MEDIA_ID_WIDTH = 4,
  parameter int unsigned AXI_ADDR_W     = 36,
  parameter int unsigned MEDIA_EXTENTS  = 256,
  parameter int unsigned EXTENT_SHIFT   = 28,
  parameter bit          FEATURE_DC     = 1'b1,
  parameter bit          FEATURE_SF     = 1'b0
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic     [     NUM_HOSTS-1:0] xbar_home_req_valid,
  input logic     [     NUM_HOSTS-1:0] home_xbar_req_pop,
  input dec_req_t [     NUM_HOSTS-1:0] xbar_home_req,
  input cfg_op_t                       cap_home_cfg,
  input bg_op_t                        san_home_bg,
  input logic                          home_san_done_valid,
  input bg_done_t                      home_san_done,
  input logic     [               1:0] home_ras_err_valid,
  input err_rec_t [               1:0] home_ras_err,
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

  // Pops answer an offered head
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

  // Background wait bound
  // A media port that holds a valid op without ready can keep the background
  // entry busy for as long as it likes, so those cycles restart the count.
  logic media_stall;

  assign media_stall = (media_awvalid && !media_awready) || (media_wvalid && !media_wready) ||
                       (media_arvalid && !media_arready);

  a_bg_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (san_home_bg_valid && !home_san_bg_ready && !media_stall) [*512] |-> 1'b0)
  else $error("%m: background op waited 512 cycles with media taking ops");

  // Responses need room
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

  // AXI payload held until ready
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

  // Every B and R expected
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

  // Firewall and media access
  localparam int unsigned ExtentW = $clog2(MEDIA_EXTENTS);
  localparam int unsigned ExtentLow = EXTENT_SHIFT - LineOffsetW;
  localparam int unsigned LineW = AXI_ADDR_W - LineOffsetW;
  localparam int unsigned RecordBound = 8;

  typedef logic [HostW+TagW-1:0] key_t;

  logic [NUM_HOSTS-1:0] mask_q[MEDIA_EXTENTS];
  int unsigned          denied_age[key_t];
  logic                 denied_read[key_t];
  logic [ExtentW-1:0]   allowed_extent[key_t];
  int unsigned          extent_busy[logic [ExtentW-1:0]];
  int unsigned          line_busy[logic [LineW-1:0]];
  logic [LineW-1:0]     read_lines[NumIds][$];
  logic [LineW-1:0]     write_lines[NumIds][$];
  logic [ExtentW-1:0]   done_extent;
  logic [LineW-1:0]     done_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned x = 0; x < MEDIA_EXTENTS; x++) begin
        mask_q[x] <= '0;
      end
      denied_age.delete();
      denied_read.delete();
      allowed_extent.delete();
      extent_busy.delete();
      line_busy.delete();
      for (int unsigned i = 0; i < NumIds; i++) begin
        read_lines[i].delete();
        write_lines[i].delete();
      end
    end else begin
      // Apply configuration ops
      if (cap_home_cfg_valid && home_cap_cfg_ready) begin
        if (cap_home_cfg.kind == CFG_ALLOCATE) begin
          mask_q[cap_home_cfg.extent[ExtentW-1:0]] <= cap_home_cfg.hosts[NUM_HOSTS-1:0];
        end else if (cap_home_cfg.kind == CFG_RELEASE) begin
          mask_q[cap_home_cfg.extent[ExtentW-1:0]] <= '0;
        end
      end

      // Judge each taken request
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (home_xbar_req_pop[h]) begin
          automatic key_t               key    = {xbar_home_req[h].host, xbar_home_req[h].tag};
          automatic logic [ExtentW-1:0] extent = xbar_home_req[h].line[ExtentLow+:ExtentW];
          if (FEATURE_DC && !mask_q[extent][h]) begin
            denied_age[key]  = 0;
            denied_read[key] = (xbar_home_req[h].opcode == OP_RD);
          end else begin
            allowed_extent[key] = extent;
            extent_busy[extent] = extent_busy.exists(extent) ? extent_busy[extent] + 1 : 1;
          end
        end
      end
      if (san_home_bg_valid && home_san_bg_ready) begin
        automatic logic [ExtentW-1:0] extent = san_home_bg.line[ExtentLow+:ExtentW];
        extent_busy[extent] = extent_busy.exists(extent) ? extent_busy[extent] + 1 : 1;
      end
      if (home_san_done_valid) begin
        done_extent = home_san_done.line[ExtentLow+:ExtentW];
        if (extent_busy.exists(done_extent) && (extent_busy[done_extent] > 1)) begin
          extent_busy[done_extent] = extent_busy[done_extent] - 1;
        end else begin
          extent_busy.delete(done_extent);
        end
      end

      // Match records and responses
      for (int unsigned r = 0; r < 2; r++) begin
        if (home_ras_err_valid[r] && (home_ras_err[r].kind == ERR_DENIED)) begin
          automatic key_t key = {home_ras_err[r].host, home_ras_err[r].tag};
          a_denied_known :
          assert (denied_age.exists(key) && (denied_age[key] != RecordBound + 1))
          else $error("%m: ERR_DENIED record for host %0d tag %0h with no denied request",
                      home_ras_err[r].host, home_ras_err[r].tag);
          if (denied_age.exists(key)) begin
            denied_age[key] = RecordBound + 1;
          end
        end
      end
      foreach (denied_age[key]) begin
        if (denied_age[key] < RecordBound) begin
          denied_age[key] = denied_age[key] + 1;
        end else if (denied_age[key] == RecordBound) begin
          a_denied_record :
          assert (1'b0)
          else $error("%m: denied request of host %0d tag %0h logged no record in %0d cycles",
                      key[TagW+:HostW], key[TagW-1:0], RecordBound);
          denied_age[key] = RecordBound + 1;
        end
      end
      if (home_xbar_ndr_valid) begin
        automatic key_t key = {home_xbar_ndr.host, home_xbar_ndr.tag};
        if (denied_read.exists(key)) begin
          a_denied_ndr :
          assert (!denied_read[key] && home_xbar_ndr.poison)
          else $error("%m: denied request of host %0d tag %0h answered by an NDR without poison",
                      home_xbar_ndr.host, home_xbar_ndr.tag);
          denied_read.delete(key);
          denied_age.delete(key);
        end
        if (allowed_extent.exists(key)) begin
          done_extent = allowed_extent[key];
          if (extent_busy.exists(done_extent) && (extent_busy[done_extent] > 1)) begin
            extent_busy[done_extent] = extent_busy[done_extent] - 1;
          end else begin
            extent_busy.delete(done_extent);
          end
          allowed_extent.delete(key);
        end
      end
      if (home_xbar_drs_valid) begin
        automatic key_t key = {home_xbar_drs.host, home_xbar_drs.tag};
        if (denied_read.exists(key)) begin
          a_denied_drs :
          assert (denied_read[key] && home_xbar_drs.poison && (home_xbar_drs.data == '0))
          else $error("%m: denied request of host %0d tag %0h answered by a DRS with data",
                      home_xbar_drs.host, home_xbar_drs.tag);
          denied_read.delete(key);
          denied_age.delete(key);
        end
        if (allowed_extent.exists(key)) begin
          done_extent = allowed_extent[key];
          if (extent_busy.exists(done_extent) && (extent_busy[done_extent] > 1)) begin
            extent_busy[done_extent] = extent_busy[done_extent] - 1;
          end else begin
            extent_busy.delete(done_extent);
          end
          allowed_extent.delete(key);
        end
      end

      // Media reads in flight only
      if (media_arvalid && media_arready) begin
        a_read_allowed :
        assert (extent_busy.exists(media_araddr[EXTENT_SHIFT+:ExtentW]))
        else $error("%m: AR to extent %0d with no allowed op on it", media_araddr[EXTENT_SHIFT+:ExtentW]);
      end
      if (media_awvalid && media_awready && !FEATURE_SF) begin
        a_write_allowed :
        assert (extent_busy.exists(media_awaddr[EXTENT_SHIFT+:ExtentW]))
        else $error("%m: AW to extent %0d with no allowed op on it", media_awaddr[EXTENT_SHIFT+:ExtentW]);
      end

      // One media op per line
      if (media_rvalid && media_rready && (read_lines[media_rid].size() != 0)) begin
        done_line = read_lines[media_rid].pop_front();
        if (line_busy.exists(done_line) && (line_busy[done_line] > 1)) begin
          line_busy[done_line] = line_busy[done_line] - 1;
        end else begin
          line_busy.delete(done_line);
        end
      end
      if (media_bvalid && media_bready && (write_lines[media_bid].size() != 0)) begin
        done_line = write_lines[media_bid].pop_front();
        if (line_busy.exists(done_line) && (line_busy[done_line] > 1)) begin
          line_busy[done_line] = line_busy[done_line] - 1;
        end else begin
          line_busy.delete(done_line);
        end
      end
      if (media_arvalid && media_arready) begin
        automatic logic [LineW-1:0] line = media_araddr[AXI_ADDR_W-1:LineOffsetW];
        a_read_line_alone :
        assert (!line_busy.exists(line))
        else $error("%m: AR to line %0h while another media op on it is in flight", line);
        read_lines[media_arid].push_back(line);
        line_busy[line] = line_busy.exists(line) ? line_busy[line] + 1 : 1;
      end
      if (media_awvalid && media_awready) begin
        automatic logic [LineW-1:0] line = media_awaddr[AXI_ADDR_W-1:LineOffsetW];
        a_write_line_alone :
        assert (!line_busy.exists(line))
        else $error("%m: AW to line %0h while another media op on it is in flight", line);
        write_lines[media_awid].push_back(line);
        line_busy[line] = line_busy.exists(line) ? line_busy[line] + 1 : 1;
      end
    end
  end

endmodule
