// Gate-level reset check

`timescale 1ps / 1ps

module tb_gls_reset
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS      = 2,
  parameter int unsigned NUM_MEDIA      = 2,
  parameter int unsigned MEDIA_ID_WIDTH = 4,
  parameter int unsigned AXI_ADDR_W     = 36,
  parameter int unsigned RESET_CYCLES   = 16,
  parameter int unsigned RUN_CYCLES     = 3000
);

  localparam int unsigned Signals = 16;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1389 clk = ~clk;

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

  // Netlist under test
  lpc_top u_dut (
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

  // X and Z tally
  int unsigned bad_bits;
  int unsigned bad_cycles;
  bit          reported[Signals];

  // Print new unknown bits
  task automatic check_output(input int unsigned id, input string name,
                              input logic [63:0] value, input int unsigned width);
    bit bad;
    bad = 1'b0;
    for (int unsigned i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        bad = 1'b1;
        bad_bits++;
        if (!reported[id]) begin
          $display("[%0d] X/Z on %s[%0d] (%b)", cycle, name, i, value[i]);
        end
      end
    end
    if (bad) reported[id] = 1'b1;
  endtask

  // Check every control output
  task automatic check_outputs();
    int unsigned bits_before;
    bits_before = bad_bits;
    check_output(0, "host_req_credit", 64'(host_req_credit), NUM_HOSTS);
    check_output(1, "host_ndr_valid", 64'(host_ndr_valid), NUM_HOSTS);
    check_output(2, "host_drs_valid", 64'(host_drs_valid), NUM_HOSTS);
    check_output(3, "host_bireq_valid", 64'(host_bireq_valid), NUM_HOSTS);
    check_output(4, "host_birsp_credit", 64'(host_birsp_credit), NUM_HOSTS);
    check_output(5, "media_awvalid", 64'(media_awvalid), NUM_MEDIA);
    check_output(6, "media_wvalid", 64'(media_wvalid), NUM_MEDIA);
    check_output(7, "media_bready", 64'(media_bready), NUM_MEDIA);
    check_output(8, "media_arvalid", 64'(media_arvalid), NUM_MEDIA);
    check_output(9, "media_rready", 64'(media_rready), NUM_MEDIA);
    check_output(10, "apb_pready", 64'(apb_pready), 1);
    check_output(11, "apb_pslverr", 64'(apb_pslverr), 1);
    check_output(12, "irq", 64'(irq), 1);
    if (bad_bits != bits_before) bad_cycles++;
  endtask

  // Count the cycles
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    bad_bits = 0;
    bad_cycles = 0;
    for (int i = 0; i < Signals; i++) reported[i] = 1'b0;

    // Idle inputs in reset
    rst_n = 1'b0;
    host_req_valid = '0;
    host_req = '0;
    host_ndr_credit = '0;
    host_drs_credit = '0;
    host_bireq_credit = '0;
    host_birsp_valid = '0;
    host_birsp = '0;
    media_awready = '0;
    media_wready = '0;
    media_bvalid = '0;
    media_bid = '0;
    media_bresp = '0;
    media_arready = '0;
    media_rvalid = '0;
    media_rid = '0;
    media_rdata = '0;
    media_rresp = '0;
    media_rlast = '0;
    media_ruser = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    $display("[%0d] reset asserted, every register starts at X", cycle);
    $fflush();

    // Release reset between clock edges
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released, checking the control outputs for %0d cycles", cycle,
             RUN_CYCLES);
    $fflush();

    // Sample after each edge
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_outputs();
      if (cycle % 100 == 0) begin
        $display("[%0d] %0d unknown output bits so far", cycle, bad_bits);
        $fflush();
      end
    end

    // Report
    $display("[%0d] apb_pready %b, host_req_credit %b, media_awvalid %b", cycle, apb_pready,
             host_req_credit, media_awvalid);
    if (bad_bits != 0) begin
      $display("GLS RESET FAILED: %0d unknown output bits over %0d cycles", bad_bits,
               bad_cycles);
      $fatal(1);
    end
    $display("GLS RESET PASSED after %0d cycles", cycle);
    $finish;
  end

endmodule
