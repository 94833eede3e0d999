// Home firewall and order proof

module lpc_home_formal
  import lpc_pkg::*;
#(
  parameter  int unsigned NUM_HOSTS       = 2,
  parameter  int unsigned NUM_MEDIA       = 8,
  parameter  int unsigned TRACKER_ENTRIES = 64,
  parameter  int unsigned MEDIA_EXTENTS   = 16,
  parameter  int unsigned EXTENT_SHIFT    = 14,
  parameter  int unsigned MEDIA_ID_WIDTH  = 2,
  parameter  int unsigned READ_BUF_SLOTS  = 8,
  parameter  int unsigned RECORD_BOUND    = 6,
  parameter  bit          CHECK_ORDER     = 1'b0,
  localparam int unsigned AXI_ADDR_W      = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS),
  localparam int unsigned ExtentW         = $clog2(MEDIA_EXTENTS),
  localparam int unsigned ExtentLow       = EXTENT_SHIFT - LineOffsetW,
  localparam int unsigned Ids             = 1 << MEDIA_ID_WIDTH,
  localparam int unsigned OutW            = 5,
  localparam int unsigned WaitW           = 5
) (
  input logic clk,
  input logic rst_n,

  input logic           [NUM_HOSTS-1:0] xbar_home_req_valid,
  input dec_req_t       [NUM_HOSTS-1:0] xbar_home_req,
  input logic           [NUM_HOSTS-1:0] xbar_home_ndr_ready,
  input logic           [NUM_HOSTS-1:0] xbar_home_drs_ready,
  input logic           [NUM_HOSTS-1:0] xbar_home_bireq_ready,
  input logic                           cap_home_cfg_valid,
  input cfg_op_t                        cap_home_cfg,
  input logic                           san_home_bg_valid,
  input bg_op_t                         san_home_bg,
  input qos_host_cfg_t  [NUM_HOSTS-1:0] regs_home_qos,
  input qos_level_cfg_t                 regs_home_level,

  input logic                      media_awready,
  input logic                      media_wready,
  input logic                      media_bvalid,
  input logic [MEDIA_ID_WIDTH-1:0] media_bid,
  input logic [               1:0] media_bresp,
  input logic                      media_arready,
  input logic                      media_rvalid,
  input logic [MEDIA_ID_WIDTH-1:0] media_rid,
  input logic [         DataW-1:0] media_rdata,
  input logic [               1:0] media_rresp,
  input logic [               1:0] media_ruser,

  input logic [ExtentW-1:0] watched_extent,
  input logic [   TagW-1:0] watched_tag,
  input logic [AXI_ADDR_W-LineOffsetW-1:0] watched_line
);

  logic       [NUM_HOSTS-1:0] home_xbar_req_pop;
  logic       [NUM_HOSTS-1:0] home_xbar_birsp_pop;
  logic                       home_xbar_ndr_valid;
  ndr_msg_t                   home_xbar_ndr;
  logic                       home_xbar_drs_valid;
  drs_msg_t                   home_xbar_drs;
  logic                       home_xbar_bireq_valid;
  bireq_msg_t                 home_xbar_bireq;
  logic                       home_cap_cfg_ready;
  logic                       home_cap_drain_valid;
  logic    [ExtentIndexW-1:0] home_cap_drain_extent;
  logic                       home_san_bg_ready;
  logic                       home_san_done_valid;
  bg_done_t                   home_san_done;
  logic                       home_ras_drop;
  logic    [             1:0] home_ras_err_valid;
  err_rec_t [            1:0] home_ras_err;
  logic                       home_regs_corrected;
  logic                       media_awvalid;
  logic    [MEDIA_ID_WIDTH-1:0] media_awid;
  logic    [    AXI_ADDR_W-1:0] media_awaddr;
  logic    [               7:0] media_awlen;
  logic    [               2:0] media_awsize;
  logic    [               1:0] media_awburst;
  logic                       media_wvalid;
  logic    [         DataW-1:0] media_wdata;
  logic    [         MaskW-1:0] media_wstrb;
  logic                       media_wlast;
  logic                       media_wuser;
  logic                       media_bready;
  logic                       media_arvalid;
  logic    [MEDIA_ID_WIDTH-1:0] media_arid;
  logic    [    AXI_ADDR_W-1:0] media_araddr;
  logic    [               7:0] media_arlen;
  logic    [               2:0] media_arsize;
  logic    [               1:0] media_arburst;
  logic                       media_rready;

  lpc_home #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .SF_ENTRIES     (MinSfEntries),
    .MEDIA_EXTENTS  (MEDIA_EXTENTS),
    .EXTENT_SHIFT   (EXTENT_SHIFT),
    .MEDIA_ID_WIDTH (MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS (READ_BUF_SLOTS),
    .FEATURE_DC     (1'b1),
    .FEATURE_SF     (1'b0)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .top_home_index       (MediaW'(0)),
    .xbar_home_req_valid  (xbar_home_req_valid),
    .xbar_home_req        (xbar_home_req),
    .home_xbar_req_pop    (home_xbar_req_pop),
    .xbar_home_birsp_valid('0),
    .xbar_home_birsp      ('0),
    .home_xbar_birsp_pop  (home_xbar_birsp_pop),
    .home_xbar_ndr_valid  (home_xbar_ndr_valid),
    .home_xbar_ndr        (home_xbar_ndr),
    .xbar_home_ndr_ready  (xbar_home_ndr_ready),
    .home_xbar_drs_valid  (home_xbar_drs_valid),
    .home_xbar_drs        (home_xbar_drs),
    .xbar_home_drs_ready  (xbar_home_drs_ready),
    .home_xbar_bireq_valid(home_xbar_bireq_valid),
    .home_xbar_bireq      (home_xbar_bireq),
    .xbar_home_bireq_ready(xbar_home_bireq_ready),
    .cap_home_cfg_valid   (cap_home_cfg_valid),
    .cap_home_cfg         (cap_home_cfg),
    .home_cap_cfg_ready   (home_cap_cfg_ready),
    .home_cap_drain_valid (home_cap_drain_valid),
    .home_cap_drain_extent(home_cap_drain_extent),
    .san_home_bg_valid    (san_home_bg_valid),
    .san_home_bg          (san_home_bg),
    .home_san_bg_ready    (home_san_bg_ready),
    .home_san_done_valid  (home_san_done_valid),
    .home_san_done        (home_san_done),
    .regs_home_qos        (regs_home_qos),
    .regs_home_level      (regs_home_level),
    .home_ras_drop        (home_ras_drop),
    .home_ras_err_valid   (home_ras_err_valid),
    .home_ras_err         (home_ras_err),
    .home_regs_corrected  (home_regs_corrected),
    .media_awvalid        (media_awvalid),
    .media_awready        (media_awready),
    .media_awid           (media_awid),
    .media_awaddr         (media_awaddr),
    .media_awlen          (media_awlen),
    .media_awsize         (media_awsize),
    .media_awburst        (media_awburst),
    .media_wvalid         (media_wvalid),
    .media_wready         (media_wready),
    .media_wdata          (media_wdata),
    .media_wstrb          (media_wstrb),
    .media_wlast          (media_wlast),
    .media_wuser          (media_wuser),
    .media_bvalid         (media_bvalid),
    .media_bready         (media_bready),
    .media_bid            (media_bid),
    .media_bresp          (media_bresp),
    .media_arvalid        (media_arvalid),
    .media_arready        (media_arready),
    .media_arid           (media_arid),
    .media_araddr         (media_araddr),
    .media_arlen          (media_arlen),
    .media_arsize         (media_arsize),
    .media_arburst        (media_arburst),
    .media_rvalid         (media_rvalid),
    .media_rready         (media_rready),
    .media_rid            (media_rid),
    .media_rdata          (media_rdata),
    .media_rresp          (media_rresp),
    .media_rlast          (1'b1),
    .media_ruser          (media_ruser)
  );

  logic                 first_q = 1'b1;
  logic [ExtentW-1:0]   extent_q;
  logic [TagW-1:0]      tag_q;
  logic [AXI_ADDR_W-LineOffsetW-1:0] watched_line_q;
  logic [NUM_HOSTS-1:0] allowed_q;
  logic [NUM_HOSTS-1:0] head_in_extent;
  logic [NUM_HOSTS-1:0] held_q;
  dec_req_t [NUM_HOSTS-1:0] held_req_q;
  logic                 cfg_held_q;
  cfg_op_t              cfg_held_op_q;
  logic                 bg_held_q;
  bg_op_t               bg_held_op_q;

  // Reset, then run
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (first_q) begin
      extent_q <= watched_extent;
      tag_q    <= watched_tag;
      watched_line_q <= watched_line;
    end
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  function automatic logic [ExtentW-1:0] extent_of(logic [LocalLineW-1:0] line);
    return line[ExtentLow+:ExtentW];
  endfunction

  function automatic logic [ExtentW-1:0] extent_of_addr(logic [AXI_ADDR_W-1:0] addr);
    return addr[EXTENT_SHIFT+:ExtentW];
  endfunction

  // Crossbar heads hold until popped, carry their own host, a defined opcode
  // and a line inside this port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      cfg_held_q <= 1'b0;
      bg_held_q  <= 1'b0;
    end else begin
      held_q     <= xbar_home_req_valid & ~home_xbar_req_pop;
      cfg_held_q <= cap_home_cfg_valid && !home_cap_cfg_ready;
      bg_held_q  <= san_home_bg_valid && !home_san_bg_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_req_q    <= xbar_home_req;
    cfg_held_op_q <= cap_home_cfg;
    bg_held_op_q  <= san_home_bg;
  end

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      head_in_extent[h] = xbar_home_req_valid[h] && (extent_of(xbar_home_req[h].line) == extent_q);
      assume (xbar_home_req[h].host == HostW'(h));
      assume (xbar_home_req[h].opcode != OP_RSV);
      assume (xbar_home_req[h].line[LocalLineW-1:AXI_ADDR_W-LineOffsetW] == '0);
      if (!first_q && held_q[h]) begin
        assume (xbar_home_req_valid[h] && (xbar_home_req[h] == held_req_q[h]));
      end
    end
    assume (cap_home_cfg.kind != cfg_kind_e'(2'd3));
    assume (cap_home_cfg.extent < ExtentIndexW'(MEDIA_EXTENTS));
    if (!first_q && cfg_held_q) begin
      assume (cap_home_cfg_valid && (cap_home_cfg == cfg_held_op_q));
    end
    if (!first_q && bg_held_q) begin
      assume (san_home_bg_valid && (san_home_bg == bg_held_op_q));
    end
    assume (san_home_bg.line[LocalLineW-1:AXI_ADDR_W-LineOffsetW] == '0);
  end

  // Follow the host mask
  logic cfg_take;
  assign cfg_take = cap_home_cfg_valid && home_cap_cfg_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q <= '0;
    end else if (cfg_take && (cap_home_cfg.extent[ExtentW-1:0] == extent_q)) begin
      if (cap_home_cfg.kind == CFG_ALLOCATE) begin
        allowed_q <= cap_home_cfg.hosts[NUM_HOSTS-1:0];
      end else if (cap_home_cfg.kind == CFG_RELEASE) begin
        allowed_q <= '0;
      end
    end
  end

  // Media answers only requests
  logic [Ids-1:0][OutW-1:0] reads_q;
  logic [Ids-1:0][OutW-1:0] writes_q;
  logic [OutW-1:0]          data_q;
  logic                     b_held_q;
  logic                     r_held_q;
  logic [MEDIA_ID_WIDTH-1:0] b_id_q;
  logic [MEDIA_ID_WIDTH-1:0] r_id_q;
  logic                     aw_fire;
  logic                     w_fire;
  logic                     b_fire;
  logic                     ar_fire;
  logic                     r_fire;

  assign aw_fire = media_awvalid && media_awready;
  assign w_fire  = media_wvalid && media_wready;
  assign b_fire  = media_bvalid && media_bready;
  assign ar_fire = media_arvalid && media_arready;
  assign r_fire  = media_rvalid && media_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
      data_q   <= '0;
      b_held_q <= 1'b0;
      r_held_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < Ids; i++) begin
        reads_q[i]  <= reads_q[i] + OutW'(ar_fire && (media_arid == MEDIA_ID_WIDTH'(i)))
                                  - OutW'(r_fire && (media_rid == MEDIA_ID_WIDTH'(i)));
        writes_q[i] <= writes_q[i] + OutW'(aw_fire && (media_awid == MEDIA_ID_WIDTH'(i)))
                                   - OutW'(b_fire && (media_bid == MEDIA_ID_WIDTH'(i)));
      end
      data_q   <= data_q + OutW'(w_fire) - OutW'(b_fire);
      b_held_q <= media_bvalid && !media_bready;
      r_held_q <= media_rvalid && !media_rready;
    end
  end

  always_ff @(posedge clk) begin
    b_id_q <= media_bid;
    r_id_q <= media_rid;
  end

  always_comb begin
    if (!first_q) begin
      assume (!media_rvalid || (reads_q[media_rid] != '0));
      assume (!media_bvalid || ((writes_q[media_bid] != '0) && (data_q != '0)));
      if (b_held_q) begin
        assume (media_bvalid && (media_bid == b_id_q));
      end
      if (r_held_q) begin
        assume (media_rvalid && (media_rid == r_id_q));
      end
    end
  end

  if (!CHECK_ORDER) begin : g_firewall
    // Background ops never touch the watched extent, and at most one host
    // request ever does, so every media access to it belongs to that request.
    // Only that request carries the watched tag, as the host ports keep tags
    // unique.
    logic watched_taken_q;
    logic watched_pop;

    assign watched_pop = ((home_xbar_req_pop & head_in_extent) != '0);

    always_comb begin
      assume (!san_home_bg_valid || (extent_of(san_home_bg.line) != extent_q));
      assume ((head_in_extent & (head_in_extent - 1'b1)) == '0);
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        assume (!xbar_home_req_valid[h] || (head_in_extent[h] == (xbar_home_req[h].tag == tag_q)));
      end
      if (watched_taken_q) begin
        assume (head_in_extent == '0);
      end
    end

    // Judge the watched request
    logic                 watched_denied_q;
    logic [HostW-1:0]     watched_host_q;
    logic [TagW-1:0]      watched_tag_q;
    logic                 watched_read_q;
    logic [WaitW-1:0]     since_q;
    logic [1:0]           records_q;
    logic [1:0]           record_now;
    logic                 denied_record;
    dec_req_t             watched_req;

    always_comb begin
      watched_req = '0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (home_xbar_req_pop[h] && head_in_extent[h]) begin
          watched_req = xbar_home_req[h];
        end
      end
    end

    always_comb begin
      record_now = '0;
      for (int unsigned r = 0; r < 2; r++) begin
        if (home_ras_err_valid[r] && (home_ras_err[r].kind == ERR_DENIED) &&
            (home_ras_err[r].host == watched_host_q) && (home_ras_err[r].tag == watched_tag_q)) begin
          record_now = record_now + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watched_taken_q  <= 1'b0;
        watched_denied_q <= 1'b0;
        watched_host_q   <= '0;
        watched_tag_q    <= '0;
        watched_read_q   <= 1'b0;
        since_q          <= '0;
        records_q        <= '0;
      end else begin
        if (watched_pop) begin
          watched_taken_q  <= 1'b1;
          watched_denied_q <= !allowed_q[watched_req.host];
          watched_host_q   <= watched_req.host;
          watched_tag_q    <= watched_req.tag;
          watched_read_q   <= (watched_req.opcode == OP_RD);
        end
        if (watched_taken_q && (since_q != '1)) begin
          since_q <= since_q + 1'b1;
        end
        if (watched_taken_q) begin
          records_q <= records_q + record_now;
        end
      end
    end

    // A denied request reaches no media port, gets a poisoned response of its
    // own kind and logs exactly one record, an allowed one logs none
    logic ndr_watched;
    logic drs_watched;

    assign ndr_watched = home_xbar_ndr_valid && (home_xbar_ndr.host == watched_host_q) &&
                         (home_xbar_ndr.tag == watched_tag_q);
    assign drs_watched = home_xbar_drs_valid && (home_xbar_drs.host == watched_host_q) &&
                         (home_xbar_drs.tag == watched_tag_q);

    always_comb begin
      if (rst_n && watched_taken_q && watched_denied_q) begin
        assert (!(media_awvalid && (extent_of_addr(media_awaddr) == extent_q)));
        assert (!(media_arvalid && (extent_of_addr(media_araddr) == extent_q)));
        assert (!ndr_watched || (!watched_read_q && home_xbar_ndr.poison));
        assert (!drs_watched || (watched_read_q && home_xbar_drs.poison &&
                                 (home_xbar_drs.data == '0)));
        assert (records_q + record_now <= 2'd1);
        if (since_q >= WaitW'(RECORD_BOUND)) begin
          assert (records_q == 2'd1);
        end
      end
      if (rst_n && watched_taken_q && !watched_denied_q) begin
        assert (records_q + record_now == 2'd0);
      end
    end
  end else begin : g_order
    // Background ops never touch the watched line and at most two host
    // requests ever do, so every media access to it belongs to one of them
    localparam int unsigned LineW = AXI_ADDR_W - LineOffsetW;
    localparam int unsigned SeqW  = 5;

    logic [NUM_HOSTS-1:0] head_on_line;
    logic [NUM_HOSTS-1:0] pop_on_line;
    logic [1:0]           taken_q;
    logic                 first_write_q;
    logic                 second_write_q;
    logic [MaskW-1:0]     first_mask_q;
    dec_req_t             popped;

    always_comb begin
      popped = '0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        head_on_line[h] = xbar_home_req_valid[h] && (xbar_home_req[h].line[LineW-1:0] == watched_line_q);
        if (home_xbar_req_pop[h] && head_on_line[h]) begin
          popped = xbar_home_req[h];
        end
      end
      pop_on_line = home_xbar_req_pop & head_on_line;
    end

    always_comb begin
      assume (!san_home_bg_valid || (san_home_bg.line[LineW-1:0] != watched_line_q));
      // Both requests pass the firewall, the denied case is the firewall proof's
      assume (watched_line_q[ExtentLow+:ExtentW] == extent_q);
      assume ((pop_on_line & ~allowed_q) == '0);
      assume ((pop_on_line & (pop_on_line - 1'b1)) == '0);
      if (taken_q == 2'd2) begin
        assume (head_on_line == '0);
      end
      // Two writes on the line carry different partial masks, so their data beats can be told apart
      if ((taken_q == 2'd1) && (pop_on_line != '0) && first_write_q && (popped.opcode != OP_RD)) begin
        assume (popped.opcode == OP_WRP);
        assume (popped.mask != first_mask_q);
      end
      if ((taken_q == 2'd0) && (pop_on_line != '0) && (popped.opcode != OP_RD)) begin
        assume (popped.opcode == OP_WRP);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q        <= '0;
        first_write_q  <= 1'b0;
        second_write_q <= 1'b0;
        first_mask_q   <= '0;
      end else if (pop_on_line != '0) begin
        taken_q <= taken_q + 1'b1;
        if (taken_q == 2'd0) begin
          first_write_q <= (popped.opcode != OP_RD);
          first_mask_q  <= popped.mask;
        end else begin
          second_write_q <= (popped.opcode != OP_RD);
        end
      end
    end

    // Follow media ops on the line through their IDs. The AXI order per ID
    // tells which response ends the op, and the W order follows AW.
    logic                      line_busy_q;
    logic                      line_write_q;
    logic [MEDIA_ID_WIDTH-1:0] line_id_q;
    logic [OutW-1:0]           line_ahead_q;
    logic                      ar_on_line;
    logic                      aw_on_line;
    logic                      line_done;
    logic [SeqW-1:0]           aw_count_q;
    logic [SeqW-1:0]           w_count_q;
    logic [SeqW-1:0]           line_aw_index_q;
    logic                      line_w_due_q;
    logic                      read_seen_q;
    logic                      write_seen_q;
    logic                      line_w_seen_q;

    assign ar_on_line = ar_fire && (media_araddr[AXI_ADDR_W-1:LineOffsetW] == watched_line_q);
    assign aw_on_line = aw_fire && (media_awaddr[AXI_ADDR_W-1:LineOffsetW] == watched_line_q);
    assign line_done  = line_busy_q && (line_ahead_q == '0) &&
                        (line_write_q ? (b_fire && (media_bid == line_id_q))
                                      : (r_fire && (media_rid == line_id_q)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_busy_q     <= 1'b0;
        line_write_q    <= 1'b0;
        line_id_q       <= '0;
        line_ahead_q    <= '0;
        aw_count_q      <= '0;
        w_count_q       <= '0;
        line_aw_index_q <= '0;
        line_w_due_q    <= 1'b0;
        read_seen_q     <= 1'b0;
        write_seen_q    <= 1'b0;
        line_w_seen_q   <= 1'b0;
      end else begin
        aw_count_q <= aw_count_q + SeqW'(aw_fire);
        w_count_q  <= w_count_q + SeqW'(w_fire);
        if (ar_on_line) begin
          line_busy_q  <= 1'b1;
          line_write_q <= 1'b0;
          line_id_q    <= media_arid;
          line_ahead_q <= reads_q[media_arid] - OutW'(r_fire && (media_rid == media_arid));
          read_seen_q  <= 1'b1;
        end else if (aw_on_line) begin
          line_busy_q     <= 1'b1;
          line_write_q    <= 1'b1;
          line_id_q       <= media_awid;
          line_ahead_q    <= writes_q[media_awid] - OutW'(b_fire && (media_bid == media_awid));
          line_aw_index_q <= aw_count_q;
          line_w_due_q    <= !write_seen_q;
          write_seen_q    <= 1'b1;
        end else if (line_done) begin
          line_busy_q <= 1'b0;
        end else if (line_busy_q && (line_ahead_q != '0) &&
                     (line_write_q ? (b_fire && (media_bid == line_id_q))
                                   : (r_fire && (media_rid == line_id_q)))) begin
          line_ahead_q <= line_ahead_q - 1'b1;
        end
        if (w_fire && line_w_due_q && (w_count_q == line_aw_index_q)) begin
          line_w_due_q  <= 1'b0;
          line_w_seen_q <= 1'b1;
        end
      end
    end

    // One media op on the line at a time, and the two requests reach media in
    // the order the home took them
    always_comb begin
      if (rst_n) begin
        assert (!(ar_on_line && aw_on_line));
        assert (!((ar_on_line || aw_on_line) && line_busy_q && !line_done));
        assert (!(ar_on_line || aw_on_line) || (taken_q != '0));
        if ((taken_q != '0) && first_write_q && !second_write_q) begin
          assert (!ar_on_line || write_seen_q);
        end
        if ((taken_q != '0) && !first_write_q && second_write_q) begin
          assert (!aw_on_line || read_seen_q);
        end
        if (w_fire && line_w_due_q && (w_count_q == line_aw_index_q) && first_write_q) begin
          assert (media_wstrb == first_mask_q);
        end
      end
    end
  end

endmodule
