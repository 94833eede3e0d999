// Lena-PMC top-level testbench

module tb_top
  import lpc_pkg::*;
  import lpc_tb_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 4,
  parameter int unsigned NUM_MEDIA       = 8,
  parameter int unsigned TRACKER_ENTRIES = 512,
  parameter int unsigned SF_ENTRIES      = 65536,
  parameter int unsigned NUM_DECODERS    = 8,
  parameter int unsigned MEDIA_EXTENTS   = 256,
  parameter int unsigned EXTENT_SHIFT    = 28,
  parameter int unsigned MEDIA_ID_WIDTH  = 4,
  parameter int unsigned REQ_CREDITS     = 16,
  parameter int unsigned XBAR_DEPTH      = 2,
  parameter int unsigned READ_BUF_SLOTS  = 64,
  parameter bit          FEATURE_SF      = 1'b1,
  parameter bit          FEATURE_DC      = 1'b1,
  parameter bit          FEATURE_SCRUB   = 1'b1,
  parameter bit          FEATURE_QOS_REG = 1'b1
);

  localparam int unsigned AXI_ADDR_W = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS);
  localparam longint unsigned EXTENT_BYTES = 64'd1 << EXTENT_SHIFT;
  localparam int unsigned HOME_ENTRIES = home_entries(TRACKER_ENTRIES, NUM_MEDIA);

  // Clock, reset and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    cycle = 0;
  end

  always #500 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Publish clock, cycle and reset
  always @(posedge clk) begin
    lpc_tb_pkg::now = cycle;
    ->lpc_tb_pkg::clk_tick;
  end

  always @(rst_n) lpc_tb_pkg::rst_n_now = rst_n;

  // Host ports
  logic        [NUM_HOSTS-1:0] host_req_valid;
  host_req_t   [NUM_HOSTS-1:0] host_req;
  logic        [NUM_HOSTS-1:0] host_req_credit;
  logic        [NUM_HOSTS-1:0] host_ndr_valid;
  host_ndr_t   [NUM_HOSTS-1:0] host_ndr;
  logic        [NUM_HOSTS-1:0] host_ndr_credit;
  logic        [NUM_HOSTS-1:0] host_drs_valid;
  host_drs_t   [NUM_HOSTS-1:0] host_drs;
  logic        [NUM_HOSTS-1:0] host_drs_credit;
  logic        [NUM_HOSTS-1:0] host_bireq_valid;
  host_bireq_t [NUM_HOSTS-1:0] host_bireq;
  logic        [NUM_HOSTS-1:0] host_bireq_credit;
  logic        [NUM_HOSTS-1:0] host_birsp_valid;
  host_birsp_t [NUM_HOSTS-1:0] host_birsp;
  logic        [NUM_HOSTS-1:0] host_birsp_credit;

  // Media ports
  logic [NUM_MEDIA-1:0]                     media_awvalid;
  logic [NUM_MEDIA-1:0]                     media_awready;
  logic [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_awid;
  logic [NUM_MEDIA-1:0][AXI_ADDR_W-1:0]     media_awaddr;
  logic [NUM_MEDIA-1:0][7:0]                media_awlen;
  logic [NUM_MEDIA-1:0][2:0]                media_awsize;
  logic [NUM_MEDIA-1:0][1:0]                media_awburst;
  logic [NUM_MEDIA-1:0]                     media_wvalid;
  logic [NUM_MEDIA-1:0]                     media_wready;
  logic [NUM_MEDIA-1:0][DataW-1:0]          media_wdata;
  logic [NUM_MEDIA-1:0][MaskW-1:0]          media_wstrb;
  logic [NUM_MEDIA-1:0]                     media_wlast;
  logic [NUM_MEDIA-1:0]                     media_wuser;
  logic [NUM_MEDIA-1:0]                     media_bvalid;
  logic [NUM_MEDIA-1:0]                     media_bready;
  logic [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_bid;
  logic [NUM_MEDIA-1:0][1:0]                media_bresp;
  logic [NUM_MEDIA-1:0]                     media_arvalid;
  logic [NUM_MEDIA-1:0]                     media_arready;
  logic [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_arid;
  logic [NUM_MEDIA-1:0][AXI_ADDR_W-1:0]     media_araddr;
  logic [NUM_MEDIA-1:0][7:0]                media_arlen;
  logic [NUM_MEDIA-1:0][2:0]                media_arsize;
  logic [NUM_MEDIA-1:0][1:0]                media_arburst;
  logic [NUM_MEDIA-1:0]                     media_rvalid;
  logic [NUM_MEDIA-1:0]                     media_rready;
  logic [NUM_MEDIA-1:0][MEDIA_ID_WIDTH-1:0] media_rid;
  logic [NUM_MEDIA-1:0][DataW-1:0]          media_rdata;
  logic [NUM_MEDIA-1:0][1:0]                media_rresp;
  logic [NUM_MEDIA-1:0]                     media_rlast;
  logic [NUM_MEDIA-1:0][1:0]                media_ruser;

  // Configuration port
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic [2:0]  apb_pprot;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        irq;

  // Device under test
  lpc_top #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .SF_ENTRIES     (SF_ENTRIES),
    .NUM_DECODERS   (NUM_DECODERS),
    .MEDIA_EXTENTS  (MEDIA_EXTENTS),
    .EXTENT_SHIFT   (EXTENT_SHIFT),
    .MEDIA_ID_WIDTH (MEDIA_ID_WIDTH),
    .REQ_CREDITS    (REQ_CREDITS),
    .XBAR_DEPTH     (XBAR_DEPTH),
    .READ_BUF_SLOTS (READ_BUF_SLOTS),
    .FEATURE_SF     (FEATURE_SF),
    .FEATURE_DC     (FEATURE_DC),
    .FEATURE_SCRUB  (FEATURE_SCRUB),
    .FEATURE_QOS_REG(FEATURE_QOS_REG)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .host_req_valid   (host_req_valid),
    .host_req         (host_req),
    .host_req_credit  (host_req_credit),
    .host_ndr_valid   (host_ndr_valid),
    .host_ndr         (host_ndr),
    .host_ndr_credit  (host_ndr_credit),
    .host_drs_valid   (host_drs_valid),
    .host_drs         (host_drs),
    .host_drs_credit  (host_drs_credit),
    .host_bireq_valid (host_bireq_valid),
    .host_bireq       (host_bireq),
    .host_bireq_credit(host_bireq_credit),
    .host_birsp_valid (host_birsp_valid),
    .host_birsp       (host_birsp),
    .host_birsp_credit(host_birsp_credit),
    .media_awvalid    (media_awvalid),
    .media_awready    (media_awready),
    .media_awid       (media_awid),
    .media_awaddr     (media_awaddr),
    .media_awlen      (media_awlen),
    .media_awsize     (media_awsize),
    .media_awburst    (media_awburst),
    .media_wvalid     (media_wvalid),
    .media_wready     (media_wready),
    .media_wdata      (media_wdata),
    .media_wstrb      (media_wstrb),
    .media_wlast      (media_wlast),
    .media_wuser      (media_wuser),
    .media_bvalid     (media_bvalid),
    .media_bready     (media_bready),
    .media_bid        (media_bid),
    .media_bresp      (media_bresp),
    .media_arvalid    (media_arvalid),
    .media_arready    (media_arready),
    .media_arid       (media_arid),
    .media_araddr     (media_araddr),
    .media_arlen      (media_arlen),
    .media_arsize     (media_arsize),
    .media_arburst    (media_arburst),
    .media_rvalid     (media_rvalid),
    .media_rready     (media_rready),
    .media_rid        (media_rid),
    .media_rdata      (media_rdata),
    .media_rresp      (media_rresp),
    .media_rlast      (media_rlast),
    .media_ruser      (media_ruser),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pwrite       (apb_pwrite),
    .apb_paddr        (apb_paddr),
    .apb_pwdata       (apb_pwdata),
    .apb_pstrb        (apb_pstrb),
    .apb_pprot        (apb_pprot),
    .apb_prdata       (apb_prdata),
    .apb_pready       (apb_pready),
    .apb_pslverr      (apb_pslverr),
    .irq              (irq)
  );

  // Host models
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    lpc_host_bfm #(
      .HOST       (h),
      .REQ_CREDITS(REQ_CREDITS)
    ) u_host (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .req_valid   (host_req_valid[h]),
      .req         (host_req[h]),
      .req_credit  (host_req_credit[h]),
      .ndr_valid   (host_ndr_valid[h]),
      .ndr         (host_ndr[h]),
      .ndr_credit  (host_ndr_credit[h]),
      .drs_valid   (host_drs_valid[h]),
      .drs         (host_drs[h]),
      .drs_credit  (host_drs_credit[h]),
      .bireq_valid (host_bireq_valid[h]),
      .bireq       (host_bireq[h]),
      .bireq_credit(host_bireq_credit[h]),
      .birsp_valid (host_birsp_valid[h]),
      .birsp       (host_birsp[h]),
      .birsp_credit(host_birsp_credit[h])
    );
  end

  // Media models
  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_media
    lpc_axi_mem_bfm #(
      .PORT  (m),
      .ID_W  (MEDIA_ID_WIDTH),
      .ADDR_W(AXI_ADDR_W)
    ) u_media (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(media_awvalid[m]),
      .awready(media_awready[m]),
      .awid   (media_awid[m]),
      .awaddr (media_awaddr[m]),
      .awlen  (media_awlen[m]),
      .awsize (media_awsize[m]),
      .awburst(media_awburst[m]),
      .wvalid (media_wvalid[m]),
      .wready (media_wready[m]),
      .wdata  (media_wdata[m]),
      .wstrb  (media_wstrb[m]),
      .wlast  (media_wlast[m]),
      .wuser  (media_wuser[m]),
      .bvalid (media_bvalid[m]),
      .bready (media_bready[m]),
      .bid    (media_bid[m]),
      .bresp  (media_bresp[m]),
      .arvalid(media_arvalid[m]),
      .arready(media_arready[m]),
      .arid   (media_arid[m]),
      .araddr (media_araddr[m]),
      .arlen  (media_arlen[m]),
      .arsize (media_arsize[m]),
      .arburst(media_arburst[m]),
      .rvalid (media_rvalid[m]),
      .rready (media_rready[m]),
      .rid    (media_rid[m]),
      .rdata  (media_rdata[m]),
      .rresp  (media_rresp[m]),
      .rlast  (media_rlast[m]),
      .ruser  (media_ruser[m])
    );
  end

  // Configuration requester
  lpc_apb_master u_apb (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (apb_psel),
    .penable(apb_penable),
    .pwrite (apb_pwrite),
    .paddr  (apb_paddr),
    .pwdata (apb_pwdata),
    .pstrb  (apb_pstrb),
    .pprot  (apb_pprot),
    .prdata (apb_prdata),
    .pready (apb_pready),
    .pslverr(apb_pslverr)
  );

  // Tag reuse cover points
  lpc_host_tag_cov #(
    .NUM_HOSTS(NUM_HOSTS)
  ) u_host_tag_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_req_valid(host_req_valid),
    .host_req      (host_req),
    .host_ndr_valid(host_ndr_valid),
    .host_ndr      (host_ndr),
    .host_drs_valid(host_drs_valid),
    .host_drs      (host_drs)
  );

  // Reference model cover points
  logic model_race_inside;

  lpc_model_cov u_model_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .race_inside(model_race_inside)
  );

  // Cycle watchdog
  lpc_watchdog #(
    .NUM_HOSTS(NUM_HOSTS),
    .NUM_MEDIA(NUM_MEDIA)
  ) u_watchdog (
    .clk  (clk),
    .cycle(cycle)
  );

  // Reference model and scoreboard
  lpc_ref_pkg::lpc_ref_model model;

  // Model BI cases
  int ref_dirty_poison_or;
  int ref_refused_read;
  int ref_poison_holder_bi;

  lpc_ref_bi_cov u_ref_bi_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .dirty_poison_or_count (ref_dirty_poison_or),
    .refused_read_count    (ref_refused_read),
    .poison_holder_bi_count(ref_poison_holder_bi)
  );

  // Port transfer counts
  longint unsigned mon_drs_count;
  longint unsigned mon_ndr_count;
  longint unsigned mon_req_count;

  // Report port transfers in order
  logic rst_prev_n;
  int   race_inside_seen;

  initial begin
    rst_prev_n = 1'b1;
    model_race_inside = 1'b0;
    race_inside_seen = 0;
  end

  always @(posedge clk) begin
    rst_prev_n <= rst_n;
    if (model != null) begin
      model_race_inside <= model.count_race_inside != race_inside_seen;
      race_inside_seen = model.count_race_inside;
      if (!rst_n) begin
        model.reset();
        if (rst_prev_n === 1'b0 &&
            (|host_ndr_valid || |host_drs_valid || |host_bireq_valid || |host_req_credit ||
             |host_birsp_credit || |media_awvalid || |media_wvalid || |media_arvalid)) begin
          tb_fail($sformatf({"cycle %0d: device output high during reset: ndr %b drs %b ",
                             "bireq %b req_credit %b birsp_credit %b aw %b w %b ar %b"},
                            cycle, host_ndr_valid, host_drs_valid, host_bireq_valid,
                            host_req_credit, host_birsp_credit, media_awvalid, media_wvalid,
                            media_arvalid));
        end
      end else begin
        // Check for unknown control outputs
        if ($isunknown({host_ndr_valid, host_drs_valid, host_bireq_valid, host_req_credit,
                        host_birsp_credit, media_awvalid, media_wvalid, media_arvalid,
                        media_bready, media_rready, apb_pready, irq})) begin
          tb_fail($sformatf("cycle %0d: device control output unknown", cycle));
        end

        // Configuration transfers
        if (apb_psel && apb_penable && apb_pready === 1'b1) begin
          if (apb_pwrite) model.apb_write(apb_paddr, apb_pwdata);
          else model.apb_read(apb_paddr, apb_prdata, apb_pslverr);
        end

        // Host to device
        for (int h = 0; h < int'(NUM_HOSTS); h++) begin
          if (host_req_valid[h]) begin
            model.req_sent(h, host_req[h], cycle);
            hosts[h].sent_cycle[host_req[h].tag] = cycle;
            mon_req_count++;
          end
          if (host_birsp_valid[h]) model.birsp_sent(h, host_birsp[h], cycle);
        end

        // Media transfers
        for (int m = 0; m < int'(NUM_MEDIA); m++) begin
          if (media_awvalid[m] && media_awready[m]) begin
            model.media_aw(m, longint'(media_awaddr[m]), int'(media_awid[m]), cycle);
          end
          if (media_wvalid[m] && media_wready[m]) begin
            model.media_w(m, media_wdata[m], media_wstrb[m], media_wuser[m], cycle);
          end
          if (media_arvalid[m] && media_arready[m]) begin
            model.media_ar(m, longint'(media_araddr[m]), int'(media_arid[m]), cycle);
          end
        end

        // Device to host
        for (int h = 0; h < int'(NUM_HOSTS); h++) begin
          if (host_ndr_valid[h]) begin
            model.ndr_seen(h, host_ndr[h], cycle);
            mon_ndr_count++;
          end
          if (host_drs_valid[h]) begin
            model.drs_seen(h, host_drs[h], cycle);
            mon_drs_count++;
          end
          if (host_bireq_valid[h]) model.bireq_seen(h, host_bireq[h], cycle);
        end

        // Decide REQs after responses
        model.cycle_end(cycle);
        ref_dirty_poison_or <= model.count_dirty_poison_or;
        ref_refused_read <= model.count_refused_read;
        ref_poison_holder_bi <= model.count_poison_holder_bi;
      end
    end
  end

  // Monitors, tasks and tests
  `include "lpc_port_monitors.svh"
  `include "lpc_tb_tasks.svh"
  `include "lpc_cfg_tasks.svh"
  `include "lpc_test_dispatch.svh"

  // Run the +TEST test
  initial begin : main
    string test_name;
    int unsigned seed;
    seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("ERROR: no +TEST given");
      $display("TEST FAILED");
      $fatal(1, "no test");
    end
    void'($value$plusargs("SEED=%d", seed));
    tb_state_init(longint'(seed), FEATURE_DC);
    begin
      int unsigned delay;
      if ($value$plusargs("HOST_CREDIT_DELAY=%d", delay)) begin
        for (int h = 0; h < MaxHosts; h++) hosts[h].credit_delay = delay;
      end
    end
    model = new(NUM_HOSTS, NUM_MEDIA, NUM_DECODERS, EXTENT_SHIFT, MEDIA_EXTENTS, FEATURE_DC);
    model.set_qos_ras_build(TRACKER_ENTRIES, READ_BUF_SLOTS, FEATURE_QOS_REG, FEATURE_SCRUB);

    // Initial media contents
    model.init_zero = !FEATURE_DC;
    model.feature_sf = FEATURE_SF;
    env = new(NUM_HOSTS, NUM_MEDIA, NUM_DECODERS, MEDIA_EXTENTS, EXTENT_SHIFT, REQ_CREDITS,
              READ_BUF_SLOTS, FEATURE_DC);
    env.model = model;
    u_watchdog.test_name = test_name;
    $display("TEST %s seed %0d: %0d hosts, %0d media ports, %0d tracker entries, dc %0d sf %0d",
             test_name, seed, NUM_HOSTS, NUM_MEDIA, TRACKER_ENTRIES, FEATURE_DC, FEATURE_SF);
    reset_dut();
    run_test(test_name);
    finish_test(test_name);
  end

endmodule
