// Configuration path testbench

module tb_config
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 4,
  parameter int unsigned NUM_MEDIA       = 4,
  parameter int unsigned NUM_DECODERS    = 4,
  parameter int unsigned MEDIA_EXTENTS   = 16,
  parameter int unsigned EXTENT_SHIFT    = 14,
  parameter int unsigned TRACKER_ENTRIES = 512,
  parameter int unsigned SF_ENTRIES      = 65536,
  parameter int unsigned MEDIA_ID_WIDTH  = 4,
  parameter int unsigned READ_BUF_SLOTS  = 64,
  parameter bit          FEATURE_SF      = 1'b1,
  parameter bit          FEATURE_DC      = 1'b1,
  parameter bit          FEATURE_SCRUB   = 1'b1,
  parameter bit          FEATURE_QOS_REG = 1'b1
);

  localparam int unsigned TableDepth = NUM_MEDIA * MEDIA_EXTENTS;
  localparam int unsigned Lines = 1 << (EXTENT_SHIFT - LineOffsetW);
  localparam int unsigned NumProducers = 2 * NUM_HOSTS + 2 * NUM_MEDIA;
  localparam longint WatchdogCycles = 1000000;
  localparam int unsigned ScrubLines = MEDIA_EXTENTS << (EXTENT_SHIFT - LineOffsetW);

  // Register addresses
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrBuildSize = 16'h0008;
  localparam logic [15:0] AddrBuildTable = 16'h000C;
  localparam logic [15:0] AddrBuildFeat = 16'h0010;
  localparam logic [15:0] AddrBuildSf = 16'h0014;
  localparam logic [15:0] AddrScratch = 16'h0018;
  localparam logic [15:0] AddrStatus = 16'h001C;
  localparam logic [15:0] AddrIrqStatus = 16'h0020;
  localparam logic [15:0] AddrIrqEnable = 16'h0024;
  localparam logic [15:0] AddrWeight = 16'h0100;
  localparam logic [15:0] AddrMbCommand = 16'h0200;
  localparam logic [15:0] AddrMbArg0 = 16'h0204;
  localparam logic [15:0] AddrMbDoorbell = 16'h0214;
  localparam logic [15:0] AddrMbStatus = 16'h0218;
  localparam logic [15:0] AddrMbResult = 16'h021C;
  localparam logic [15:0] AddrErrLevel = 16'h0300;
  localparam logic [15:0] AddrErrPop = 16'h0304;
  localparam logic [15:0] AddrErrRecord0 = 16'h0308;
  localparam logic [15:0] AddrErrRecord1 = 16'h030C;
  localparam logic [15:0] AddrErrRecord2 = 16'h0310;
  localparam logic [15:0] AddrErrDrops = 16'h0314;
  localparam logic [15:0] AddrCorrected = 16'h0380;

  localparam logic [15:0] DecHpaBaseLo = 16'h00;
  localparam logic [15:0] DecHpaBaseHi = 16'h04;
  localparam logic [15:0] DecHpaSizeLo = 16'h08;
  localparam logic [15:0] DecHpaSizeHi = 16'h0C;
  localparam logic [15:0] DecDpaBaseLo = 16'h10;
  localparam logic [15:0] DecDpaBaseHi = 16'h14;
  localparam logic [15:0] DecWays = 16'h18;
  localparam logic [15:0] DecGran = 16'h1C;
  localparam logic [15:0] DecTargetsLo = 16'h20;
  localparam logic [15:0] DecTargetsHi = 16'h24;
  localparam logic [15:0] DecControl = 16'h28;
  localparam logic [15:0] DecStatus = 16'h2C;

  localparam logic [3:0] IrqMbDone = 4'b0001;
  localparam logic [3:0] IrqNonEmpty = 4'b0100;
  localparam logic [3:0] IrqDrop = 4'b1000;

  // Model extent states
  typedef enum int {
    M_FREE,
    M_ALLOCATED,
    M_RELEASING,
    M_QUEUED,
    M_SANITIZING
  } model_state_e;

  typedef struct {
    logic [HpaW-1:0]                hpa_base;
    logic [HpaW-1:0]                hpa_size;
    logic [MaxLocalAddrW-1:0]       dpa_base;
    logic [3:0]                     ways;
    logic [2:0]                     gran;
    logic [MaxWays-1:0][MediaW-1:0] targets;
  } dec_shadow_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int unsigned errors;

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle >= WatchdogCycles) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Device under test
  logic                                          apb_psel;
  logic                                          apb_penable;
  logic                                          apb_pwrite;
  logic        [         15:0]                   apb_paddr;
  logic                                          master_psel;
  logic                                          master_penable;
  logic                                          master_pwrite;
  logic        [         15:0]                   master_paddr;
  logic        [         31:0]                   master_pwdata;
  logic        [          3:0]                   master_pstrb;
  logic        [          2:0]                   master_pprot;
  logic        [NUM_MEDIA-1:0]                   home_drop;
  logic        [         31:0]                   apb_pwdata;
  logic        [          3:0]                   apb_pstrb;
  logic        [          2:0]                   apb_pprot;
  logic        [         31:0]                   apb_prdata;
  logic                                          apb_pready;
  logic                                          apb_pslverr;
  logic                                          irq;
  logic                                          cap_port_init_done;
  logic        [NUM_HOSTS-1:0]                   regs_dec_cfg_valid;
  dec_cfg_t    [NUM_HOSTS-1:0]                   regs_dec_cfg;
  logic        [NUM_HOSTS-1:0]                   dec_regs_cfg_done;
  dec_status_e [NUM_HOSTS-1:0]                   dec_regs_cfg_status;
  logic        [NUM_HOSTS-1:0]                   port_ras_err_valid;
  err_rec_t    [NUM_HOSTS-1:0]                   port_ras_err;
  logic        [NUM_HOSTS-1:0]                   dec_ras_err_valid;
  err_rec_t    [NUM_HOSTS-1:0]                   dec_ras_err;
  logic        [NUM_MEDIA-1:0]                   cap_home_cfg_valid;
  cfg_op_t     [NUM_MEDIA-1:0]                   cap_home_cfg;
  logic        [NUM_MEDIA-1:0]                   home_cap_cfg_ready;
  logic        [NUM_MEDIA-1:0]                   home_cap_drain_valid;
  logic        [NUM_MEDIA-1:0][ExtentIndexW-1:0] home_cap_drain_extent;
  logic        [NUM_MEDIA-1:0]                   san_home_bg_valid;
  bg_op_t      [NUM_MEDIA-1:0]                   san_home_bg;
  logic        [NUM_MEDIA-1:0]                   home_san_bg_ready;
  logic        [NUM_MEDIA-1:0]                   home_bg_ready_q;
  logic        [NUM_MEDIA-1:0]                   home_san_done_valid;
  bg_done_t    [NUM_MEDIA-1:0]                   home_san_done;
  logic        [NUM_HOSTS-1:0][             3:0] regs_home_weight;
  qos_host_cfg_t [NUM_HOSTS-1:0]                 regs_home_qos;
  qos_level_cfg_t                                regs_home_level;
  qos_reg_cfg_t  [NUM_HOSTS-1:0]                 regs_host_reg;
  logic        [NUM_MEDIA-1:0][             1:0] home_ras_err_valid;
  err_rec_t    [NUM_MEDIA-1:0][             1:0] home_ras_err;
  logic        [NUM_MEDIA-1:0]                   home_regs_corrected;
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_weight
    assign regs_home_weight[h] = regs_home_qos[h].weight;
  end

  lpc_config #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .NUM_DECODERS   (NUM_DECODERS),
    .MEDIA_EXTENTS  (MEDIA_EXTENTS),
    .EXTENT_SHIFT   (EXTENT_SHIFT),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .SF_ENTRIES     (SF_ENTRIES),
    .MEDIA_ID_WIDTH (MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS (READ_BUF_SLOTS),
    .FEATURE_SF     (FEATURE_SF),
    .FEATURE_DC     (FEATURE_DC),
    .FEATURE_SCRUB  (FEATURE_SCRUB),
    .FEATURE_QOS_REG(FEATURE_QOS_REG)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pwdata           (apb_pwdata),
    .apb_pstrb            (apb_pstrb),
    .apb_pprot            (apb_pprot),
    .apb_prdata           (apb_prdata),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .irq                  (irq),
    .cap_port_init_done   (cap_port_init_done),
    .regs_dec_cfg_valid   (regs_dec_cfg_valid),
    .regs_dec_cfg         (regs_dec_cfg),
    .dec_regs_cfg_done    (dec_regs_cfg_done),
    .dec_regs_cfg_status  (dec_regs_cfg_status),
    .port_ras_err_valid   (port_ras_err_valid),
    .port_ras_err         (port_ras_err),
    .dec_ras_err_valid    (dec_ras_err_valid),
    .dec_ras_err          (dec_ras_err),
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
    .regs_host_reg        (regs_host_reg),
    .home_ras_drop        (home_drop),
    .home_ras_err_valid   (home_ras_err_valid),
    .home_ras_err         (home_ras_err),
    .home_regs_corrected  (home_regs_corrected)
  );

  // Unchecked QoS outputs
  logic unused_qos;
  assign unused_qos = ^{regs_home_level, regs_host_reg};

  lpc_apb_master u_apb (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (master_psel),
    .penable(master_penable),
    .pwrite (master_pwrite),
    .paddr  (master_paddr),
    .pwdata (master_pwdata),
    .pstrb  (master_pstrb),
    .pprot  (master_pprot),
    .prdata (apb_prdata),
    .pready (apb_pready),
    .pslverr(apb_pslverr)
  );

  // A test may drive the APB pins itself, for transfers that span a reset
  bit manual_apb;
  logic manual_psel;
  logic manual_penable;
  logic manual_pwrite;
  logic [15:0] manual_paddr;
  logic [31:0] manual_pwdata;
  logic [3:0] manual_pstrb;

  initial begin
    manual_apb     = 1'b0;
    manual_psel    = 1'b0;
    manual_penable = 1'b0;
    manual_pwrite  = 1'b0;
    manual_paddr   = '0;
    manual_pwdata  = '0;
    manual_pstrb   = '0;
  end

  assign apb_psel    = manual_apb ? manual_psel : master_psel;
  assign apb_penable = manual_apb ? manual_penable : master_penable;
  assign apb_pwrite  = manual_apb ? manual_pwrite : master_pwrite;
  assign apb_paddr   = manual_apb ? manual_paddr : master_paddr;
  assign apb_pwdata  = manual_apb ? manual_pwdata : master_pwdata;
  assign apb_pstrb   = manual_apb ? manual_pstrb : master_pstrb;
  assign apb_pprot   = manual_apb ? 3'b000 : master_pprot;

  // Report a failed check
  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  // Extent table and home model

  model_state_e       ms                   [        TableDepth];
  logic         [7:0] model_hosts          [        TableDepth];
  bit                 model_shared         [        TableDepth];
  bit                 from_reset           [        TableDepth];
  bit                 expect_alloc         [        TableDepth];
  bit                 expect_release       [        TableDepth];
  longint             drain_due            [        TableDepth];
  longint             drained_at           [        TableDepth];
  bit                 drain_hold           [        TableDepth];
  int unsigned        zero_count           [        TableDepth];
  int unsigned        zero_inflight        [        TableDepth];
  bit                 zeroed               [TableDepth * Lines];
  byte unsigned       mem_tag              [TableDepth * Lines];
  int unsigned        cfg_ops;
  int unsigned        command_ops;
  int unsigned        free_ops;
  int unsigned        frees_since_reset;
  int unsigned        zero_writes;
  int unsigned        cfg_ready_pct = 70;
  int unsigned        bg_ready_pct = 80;
  int unsigned        drain_delay_max = 40;

  // Reset the model
  function automatic void model_reset();
    frees_since_reset = 0;
    /*verilator unroll_disable*/
    for (int g = 0; g < TableDepth; g++) begin
      ms[g]             = FEATURE_DC ? M_QUEUED : M_FREE;
      model_hosts[g]    = '0;
      model_shared[g]   = 1'b0;
      from_reset[g]     = 1'b1;
      expect_alloc[g]   = 1'b0;
      expect_release[g] = 1'b0;
      drain_due[g]      = -1;
      drain_hold[g]     = 1'b0;
      zero_count[g]     = 0;
      zero_inflight[g]  = 0;
      /*verilator unroll_disable*/
      for (int l = 0; l < Lines; l++) zeroed[g*Lines+l] = 1'b0;
    end
  endfunction

  initial begin
    /*verilator unroll_disable*/
    for (int i = 0; i < TableDepth * Lines; i++) mem_tag[i] = 8'h00;
    model_reset();
    cfg_ops = 0;
    command_ops = 0;
    free_ops = 0;
    zero_writes = 0;
  end

  // Take a configuration op
  function automatic void home_cfg(int m, cfg_op_t op);
    int g;
    g = m * MEDIA_EXTENTS + int'(op.extent);
    cfg_ops++;
    if (int'(op.extent) >= MEDIA_EXTENTS) begin
      fail($sformatf("home %0d got a configuration op for extent %0d", m, op.extent));
      return;
    end
    case (op.kind)
      CFG_ALLOCATE: begin
        if (!expect_alloc[g]) fail($sformatf("unexpected CFG_ALLOCATE for extent %0d", g));
        if (op.hosts != model_hosts[g] || op.shared != model_shared[g]) begin
          fail($sformatf(
               "CFG_ALLOCATE for extent %0d has hosts %h shared %0d, expected %h %0d",
               g,
               op.hosts,
               op.shared,
               model_hosts[g],
               model_shared[g]
               ));
        end
        expect_alloc[g] = 1'b0;
        ms[g] = M_ALLOCATED;
        command_ops++;
      end
      CFG_RELEASE: begin
        if (!expect_release[g]) fail($sformatf("unexpected CFG_RELEASE for extent %0d", g));
        if (op.shared != model_shared[g]) begin
          fail($sformatf("CFG_RELEASE for extent %0d dropped the shared bit", g));
        end
        expect_release[g] = 1'b0;
        ms[g] = M_RELEASING;
        model_hosts[g] = '0;
        command_ops++;
        drain_due[g] = cycle + longint'($urandom_range(1, drain_delay_max));
      end
      CFG_FREE: begin
        if (ms[g] != M_SANITIZING) begin
          fail($sformatf("CFG_FREE for extent %0d in model state %s", g, ms[g].name()));
        end
        if (zero_count[g] != Lines || zero_inflight[g] != 0) begin
          fail($sformatf(
               "extent %0d freed after %0d of %0d zero writes, %0d in flight",
               g,
               zero_count[g],
               Lines,
               zero_inflight[g]
               ));
        end
        /*verilator unroll_disable*/
        for (int l = 0; l < Lines; l++) begin
          if (mem_tag[g*Lines+l] != 0) begin
            fail($sformatf("extent %0d freed with old data in line %0d", g, l));
            break;
          end
        end
        ms[g] = M_FREE;
        model_hosts[g] = '0;
        model_shared[g] = 1'b0;
        from_reset[g] = 1'b0;
        free_ops++;
        frees_since_reset++;
      end
      default: fail($sformatf("home %0d got configuration op kind %0d", m, op.kind));
    endcase
  endfunction

  // Mark drained and queued
  function automatic void home_drained(int g);
    ms[g] = M_QUEUED;
    drained_at[g] = cycle;
    from_reset[g] = 1'b0;
    drain_due[g] = -1;
    zero_count[g] = 0;
    /*verilator unroll_disable*/
    for (int l = 0; l < Lines; l++) zeroed[g*Lines+l] = 1'b0;
  endfunction

  // Take a zero write
  function automatic void home_zero_issue(int m, bg_op_t op);
    int ext;
    int line;
    int g;
    ext  = int'(op.line >> (EXTENT_SHIFT - LineOffsetW));
    line = int'(op.line & (Lines - 1));
    if (ext >= MEDIA_EXTENTS || op.kind != BG_ZERO_WRITE) begin
      fail($sformatf("home %0d got background op %h", m, op));
      return;
    end
    g = m * MEDIA_EXTENTS + ext;
    if (ms[g] == M_QUEUED) begin
      ms[g] = M_SANITIZING;
    end else if (ms[g] != M_SANITIZING) begin
      fail($sformatf("zero write to extent %0d in model state %s", g, ms[g].name()));
    end
    if (zeroed[g*Lines+line]) begin
      fail($sformatf("second zero write to line %0d of extent %0d", line, g));
    end
    zeroed[g*Lines+line] = 1'b1;
    zero_count[g]++;
    zero_inflight[g]++;
    zero_writes++;
  endfunction

  function automatic void home_zero_done(int m, int unsigned line_word);
    int ext;
    int line;
    int g;
    ext = int'(line_word >> (EXTENT_SHIFT - LineOffsetW));
    line = int'(line_word & (Lines - 1));
    g = m * MEDIA_EXTENTS + ext;
    mem_tag[g*Lines+line] = 8'h00;
    zero_inflight[g]--;
  endfunction

  // Home models
  for (genvar m = 0; m < NUM_MEDIA; m++) begin : g_home
    assign home_san_bg_ready[m] = home_bg_ready_q[m];

    int unsigned pending_line[$];
    longint      pending_due [$];
    bit          pending_scrub[$];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        home_cap_cfg_ready[m]    <= 1'b0;
        home_bg_ready_q[m]       <= 1'b0;
        home_san_done_valid[m]   <= 1'b0;
        home_san_done[m]         <= '0;
        home_cap_drain_valid[m]  <= 1'b0;
        home_cap_drain_extent[m] <= '0;
        pending_line.delete();
        pending_due.delete();
        pending_scrub.delete();
      end else begin
        home_cap_cfg_ready[m] <= ($urandom_range(0, 99) < cfg_ready_pct);
        home_bg_ready_q[m]    <= ($urandom_range(0, 99) < bg_ready_pct);

        if (cap_home_cfg_valid[m] && home_cap_cfg_ready[m]) begin
          home_cfg(m, cap_home_cfg[m]);
        end

        // Background ops in order
        if (san_home_bg_valid[m] && home_san_bg_ready[m]) begin
          longint due;
          if (san_home_bg[m].kind == BG_SCRUB_READ) begin
            home_scrub_issue(m, san_home_bg[m]);
          end else begin
            home_zero_issue(m, san_home_bg[m]);
          end
          due = cycle + longint'($urandom_range(2, 24));
          if (pending_due.size() != 0 && pending_due[$] > due) due = pending_due[$];
          pending_line.push_back(int'(san_home_bg[m].line));
          pending_due.push_back(due);
          pending_scrub.push_back(san_home_bg[m].kind == BG_SCRUB_READ);
        end

        home_san_done_valid[m] <= 1'b0;
        if (pending_due.size() != 0 && pending_due[0] <= cycle) begin
          int unsigned line_word;
          bit          scrub;
          line_word = pending_line.pop_front();
          scrub     = pending_scrub.pop_front();
          void'(pending_due.pop_front());
          if (!scrub) home_zero_done(m, line_word);
          home_san_done_valid[m] <= 1'b1;
          home_san_done[m].kind  <= scrub ? BG_SCRUB_READ : BG_ZERO_WRITE;
          home_san_done[m].line  <= LocalLineW'(line_word);
          home_san_done[m].error <= 1'b0;
        end

        // Drain a finished release
        home_cap_drain_valid[m] <= 1'b0;
        /*verilator unroll_disable*/
        for (int e = 0; e < MEDIA_EXTENTS; e++) begin
          int g;
          g = m * MEDIA_EXTENTS + e;
          if (drain_due[g] >= 0 && drain_due[g] <= cycle && !drain_hold[g]) begin
            home_drained(g);
            home_cap_drain_valid[m]  <= 1'b1;
            home_cap_drain_extent[m] <= ExtentIndexW'(e);
            break;
          end
        end
      end
    end

    // No zero writes without dynamic capacity and no scrub reads without the scrub
    always @(posedge clk) begin
      if (rst_n && !FEATURE_DC && (cap_home_cfg_valid[m] ||
                                   (san_home_bg_valid[m] && san_home_bg[m].kind == BG_ZERO_WRITE))) begin
        fail($sformatf("home %0d got an op in a build without dynamic capacity", m));
      end
      if (rst_n && !FEATURE_SCRUB && san_home_bg_valid[m] && san_home_bg[m].kind == BG_SCRUB_READ) begin
        fail($sformatf("home %0d got a scrub read in a build without the scrub", m));
      end
    end
  end

  // Decoder models

  dec_shadow_t shadow            [NUM_HOSTS][NUM_DECODERS];
  bit          committed         [NUM_HOSTS][NUM_DECODERS];
  bit          locked            [NUM_HOSTS][NUM_DECODERS];
  int unsigned dec_delay_min = 1;
  int unsigned dec_delay_max = 6;
  int unsigned dec_commands;
  int unsigned dec_uncommits;

  initial begin
    dec_commands  = 0;
    dec_uncommits = 0;
    /*verilator unroll_disable*/
    for (int h = 0; h < NUM_HOSTS; h++) begin
      /*verilator unroll_disable*/
      for (int d = 0; d < NUM_DECODERS; d++) shadow[h][d] = '{default: '0};
    end
  end

  // Live shared extent in range
  function automatic bit shared_busy(dec_shadow_t f);
    int ways;
    longint rows;
    longint base;
    ways = int'(ways_count(ways_e'(f.ways)));
    if (ways == 0) return 1'b0;
    rows = (longint'(f.hpa_size) >> EXTENT_SHIFT) / longint'(ways);
    base = longint'(f.dpa_base) >> EXTENT_SHIFT;
    /*verilator unroll_disable*/
    for (int p = 0; p < ways; p++) begin
      /*verilator unroll_disable*/
      for (longint r = 0; r < rows; r++) begin
        int port;
        longint local_ext;
        port = int'(f.targets[p]);
        local_ext = base + r;
        if (port < NUM_MEDIA && local_ext < longint'(MEDIA_EXTENTS)) begin
          int g;
          g = port * MEDIA_EXTENTS + int'(local_ext);
          if (model_shared[g] && ms[g] != M_FREE) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_decoder
    bit          busy;
    longint      due;
    dec_status_e status;
    dec_cfg_t    command;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dec_regs_cfg_done[h]   <= 1'b0;
        dec_regs_cfg_status[h] <= DEC_ST_OK;
        busy = 1'b0;
        /*verilator unroll_disable*/
        for (int d = 0; d < NUM_DECODERS; d++) begin
          committed[h][d] = 1'b0;
          locked[h][d] = 1'b0;
        end
      end else begin
        dec_regs_cfg_done[h] <= 1'b0;
        if (busy && cycle >= due) begin
          dec_regs_cfg_done[h]   <= 1'b1;
          dec_regs_cfg_status[h] <= status;
          busy = 1'b0;
        end
        if (regs_dec_cfg_valid[h]) begin
          dec_shadow_t expected;
          command = regs_dec_cfg[h];
          dec_commands++;
          if (busy) fail($sformatf("host %0d got a decoder command while one was running", h));
          if (int'(command.index) >= NUM_DECODERS) begin
            fail($sformatf("host %0d got a command for decoder %0d", h, command.index));
          end else begin
            expected = shadow[h][int'(command.index)];
            if (command.hpa_base != expected.hpa_base || command.hpa_size != expected.hpa_size ||
                command.dpa_base != expected.dpa_base || command.ways != expected.ways ||
                command.gran != expected.gran || command.targets != expected.targets) begin
              fail($sformatf(
                   "host %0d decoder %0d command fields differ from the registers", h, command.index
                   ));
            end
            if (command.op == DEC_OP_COMMIT) begin
              status = (command.hpa_base[EXTENT_SHIFT-1:0] != '0) ? DEC_ST_ALIGN : DEC_ST_OK;
              if (status == DEC_ST_OK) committed[h][int'(command.index)] = 1'b1;
            end else begin
              dec_uncommits++;
              if (locked[h][int'(command.index)]) begin
                fail($sformatf("host %0d decoder %0d uncommit sent while locked", h, command.index
                     ));
              end
              if (FEATURE_DC && shared_busy(expected)) begin
                fail(
                    $sformatf(
                    "host %0d decoder %0d uncommit sent over a live shared extent", h, command.index
                    ));
              end
              status = DEC_ST_OK;
              committed[h][int'(command.index)] = 1'b0;
            end
          end
          busy = 1'b1;
          due  = cycle + longint'($urandom_range(dec_delay_min, dec_delay_max));
        end
      end
    end
  end

  // Error-record producers

  logic     [NumProducers-1:0] prod_valid;
  err_rec_t [NumProducers-1:0] prod_rec;

  always_comb begin
    /*verilator unroll_disable*/
    for (int h = 0; h < NUM_HOSTS; h++) begin
      port_ras_err_valid[h] = prod_valid[h];
      port_ras_err[h]       = prod_rec[h];
      dec_ras_err_valid[h]  = prod_valid[NUM_HOSTS+h];
      dec_ras_err[h]        = prod_rec[NUM_HOSTS+h];
    end
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) begin
      home_ras_err_valid[m][0] = prod_valid[2*NUM_HOSTS+m];
      home_ras_err[m][0]       = prod_rec[2*NUM_HOSTS+m];
      home_ras_err_valid[m][1] = prod_valid[2*NUM_HOSTS+NUM_MEDIA+m];
      home_ras_err[m][1]       = prod_rec[2*NUM_HOSTS+NUM_MEDIA+m];
    end
  end

  initial begin
    prod_valid = '0;
    prod_rec = '0;
    home_regs_corrected = '0;
    home_drop = '0;
  end

  // Record that a producer would log, its address carries a serial number
  function automatic err_rec_t make_record(int p, int unsigned serial);
    err_rec_t rec;
    rec.host = HostW'(p % NUM_HOSTS);
    rec.tag  = TagW'(p);
    rec.port = '0;
    rec.addr = {20'h5A5A5, 32'(serial)};
    if (p < NUM_HOSTS) begin
      rec.source = SRC_HOST_PORT;
      rec.kind   = ERR_TAG_DUPLICATE;
    end else if (p < 2 * NUM_HOSTS) begin
      rec.source = SRC_DECODE;
      rec.kind   = ERR_DECODE_MISS;
    end else if (p < 2 * NUM_HOSTS + NUM_MEDIA) begin
      rec.source = SRC_HOME;
      rec.kind   = ERR_DENIED;
      rec.port   = MediaW'(p - 2 * NUM_HOSTS);
    end else begin
      rec.source = SRC_MEDIA;
      rec.kind   = (serial % 2 == 0) ? ERR_MEDIA_POISON : ERR_MEDIA_WRITE;
      rec.port   = MediaW'(p - 2 * NUM_HOSTS - NUM_MEDIA);
    end
    return rec;
  endfunction

  // APB access

  // One process runs and checks every transfer, so the callers stay small
  bit           apb_go;
  bit           apb_done;
  bit           apb_req_write;
  logic  [15:0] apb_req_addr;
  logic  [31:0] apb_req_wdata;
  logic  [ 3:0] apb_req_strb;
  bit           apb_req_expect_err;
  bit           apb_req_check;
  logic  [31:0] apb_req_expected;
  string        apb_req_what;
  logic  [31:0] apb_rsp_rdata;
  bit           apb_rsp_slverr;
  bit           apb_rsp_ok;

  initial begin
    apb_go   = 1'b0;
    apb_done = 1'b0;
    forever begin
      wait (apb_go);
      u_apb.transfer(apb_req_write, apb_req_addr, apb_req_wdata, apb_req_strb, apb_rsp_rdata,
                     apb_rsp_slverr, apb_rsp_ok);
      if (!apb_rsp_ok) fail($sformatf("APB transfer at %h did not complete", apb_req_addr));
      if (apb_rsp_slverr != apb_req_expect_err) begin
        fail($sformatf(
             "APB %s %h: PSLVERR %0d, expected %0d",
             apb_req_write ? "write" : "read",
             apb_req_addr,
             apb_rsp_slverr,
             apb_req_expect_err
             ));
      end
      if (apb_req_check && apb_rsp_rdata !== apb_req_expected) begin
        fail($sformatf(
             "%s at %h reads %h, expected %h",
             apb_req_what,
             apb_req_addr,
             apb_rsp_rdata,
             apb_req_expected
             ));
      end
      apb_go   = 1'b0;
      apb_done = 1'b1;
    end
  end

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input bit expect_err, input bit check,
                            input logic [31:0] expected, input string what,
                            output logic [31:0] rdata);
    apb_req_write      = write;
    apb_req_addr       = addr;
    apb_req_wdata      = data;
    apb_req_strb       = strb;
    apb_req_expect_err = expect_err;
    apb_req_check      = check;
    apb_req_expected   = expected;
    apb_req_what       = what;
    apb_done           = 1'b0;
    apb_go             = 1'b1;
    wait (apb_done);
    rdata = apb_rsp_rdata;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    apb_access(1'b1, addr, data, strb, expect_err, 1'b0, '0, "", rdata);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    apb_access(1'b0, addr, '0, 4'h0, expect_err, 1'b0, '0, "", data);
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    apb_access(1'b0, addr, '0, 4'h0, 1'b0, 1'b1, expected, what, data);
  endtask

  function automatic logic [15:0] dec_addr(int h, int d, logic [15:0] offset);
    return 16'h1000 + 16'(h) * 16'h200 + 16'(d) * 16'h40 + offset;
  endfunction

  // Bounded register poll
  task automatic poll(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] value,
                      input longint limit, input string what);
    logic [31:0] data;
    longint start;
    start = cycle;
    forever begin
      apb_read(addr, data);
      if ((data & mask) == value) break;
      if (cycle - start > limit) begin
        fail($sformatf("%s: %h still reads %h after %0d cycles", what, addr, data, limit));
        break;
      end
    end
  endtask

  // Mailbox

  // Mailbox codes as int
  localparam int CmdNop = int'(MB_NOP);
  localparam int CmdAddExtent = int'(MB_ADD_EXTENT);
  localparam int CmdReleaseExtent = int'(MB_RELEASE_EXTENT);
  localparam int CmdGetExtent = int'(MB_GET_EXTENT);
  localparam int RcOk = int'(MB_RC_OK);
  localparam int RcBadCommand = int'(MB_RC_BAD_COMMAND);
  localparam int RcBadIndex = int'(MB_RC_BAD_INDEX);
  localparam int RcBadState = int'(MB_RC_BAD_STATE);
  localparam int RcBadArgument = int'(MB_RC_BAD_ARGUMENT);
  localparam int RcUnsupported = int'(MB_RC_UNSUPPORTED);
  localparam int RcAmbiguous = -1;

  longint get_start;

  // Expected return code from the model, RcAmbiguous when a zeroing race decides it
  function automatic int predict_rc(int command, longint first, longint count, int hosts,
                                    bit shared);
    bit is_range;
    bit is_extent;
    bit ambiguous;
    is_range  = (command == CmdAddExtent) || (command == CmdReleaseExtent);
    is_extent = is_range || (command == CmdGetExtent);
    if (!is_extent && command != CmdNop) return RcBadCommand;
    if (is_extent && !FEATURE_DC) return RcUnsupported;
    if (command == CmdNop) return RcOk;
    if (is_range && count == 0) return RcBadArgument;
    if (command == CmdAddExtent && (hosts == 0 || (hosts >> NUM_HOSTS) != 0)) begin
      return RcBadArgument;
    end
    if (command == CmdAddExtent && !shared && (hosts & (hosts - 1)) != 0) begin
      return RcBadArgument;
    end
    if (first >= longint'(TableDepth)) return RcBadIndex;
    if (is_range && first + count > longint'(TableDepth)) return RcBadIndex;
    if (command == CmdGetExtent) return RcOk;
    ambiguous = 1'b0;
    /*verilator unroll_disable*/
    for (longint g = first; g < first + count; g++) begin
      if (command == CmdAddExtent) begin
        if (ms[int'(g)] == M_ALLOCATED || ms[int'(g)] == M_RELEASING) return RcBadState;
        if (ms[int'(g)] == M_QUEUED || ms[int'(g)] == M_SANITIZING) ambiguous = 1'b1;
      end else if (ms[int'(g)] != M_ALLOCATED) begin
        return RcBadState;
      end
    end
    return ambiguous ? RcAmbiguous : RcOk;
  endfunction

  // Run one command
  task automatic mb_run(input int command, input logic [31:0] a0, input logic [31:0] a1,
                        input logic [31:0] a2, input logic [31:0] a3, output int rc,
                        output logic [31:0] result);
    logic [31:0] status;
    longint start;
    apb_write(AddrMbCommand, 32'(command));
    apb_write(AddrMbArg0, a0);
    apb_write(AddrMbArg0 + 4, a1);
    apb_write(AddrMbArg0 + 8, a2);
    apb_write(AddrMbArg0 + 12, a3);
    apb_write(AddrMbDoorbell, 32'h1);
    start = cycle;
    forever begin
      apb_read(AddrMbStatus, status);
      if (!status[0]) break;
      if (cycle - start > 20000) begin
        fail("mailbox stays busy");
        break;
      end
    end
    rc = int'(status[15:8]);
    apb_read(AddrMbResult, result);
  endtask

  // Run and check a command
  task automatic mb_check_body(input int command, input longint first, input longint count,
                               input int hosts, input bit shared, input int expected_override);
    int expected;
    int rc;
    int ops_before;
    logic [31:0] result;
    model_state_e before_state;
    bit before_reset;
    logic [7:0] before_hosts;
    bit before_shared;
    expected = (expected_override != -2) ? expected_override :
        predict_rc(command, first, count, hosts, shared);
    if (expected == RcAmbiguous) begin
      fail("directed command with an outcome decided by zeroing");
      return;
    end
    if (expected == RcOk) begin
      /*verilator unroll_disable*/
      for (longint g = first; g < first + count && command != CmdGetExtent; g++) begin
        if (command == CmdAddExtent) begin
          expect_alloc[int'(g)] = 1'b1;
          model_hosts[int'(g)]  = 8'(hosts);
          model_shared[int'(g)] = shared;
        end else if (command == CmdReleaseExtent) begin
          expect_release[int'(g)] = 1'b1;
        end
      end
    end
    ops_before = command_ops;
    if (command == CmdGetExtent && first < longint'(TableDepth)) begin
      before_state  = ms[int'(first)];
      before_reset  = from_reset[int'(first)];
      before_hosts  = model_hosts[int'(first)];
      before_shared = model_shared[int'(first)];
    end
    get_start = cycle;
    mb_run(command, 32'(first), 32'(count), 32'(hosts), 32'(shared), rc, result);
    if (rc != expected) begin
      fail($sformatf(
           "command %0d first %0d count %0d hosts %h: code %0d, expected %0d",
           command,
           first,
           count,
           hosts,
           rc,
           expected
           ));
    end
    if (expected != RcOk && command_ops != ops_before) begin
      fail($sformatf(
           "failed command %0d sent %0d configuration ops", command, command_ops - ops_before));
    end
    if (expected == RcOk && (command == CmdAddExtent || command == CmdReleaseExtent)) begin
      /*verilator unroll_disable*/
      for (longint g = first; g < first + count; g++) begin
        if (expect_alloc[int'(g)] || expect_release[int'(g)]) begin
          fail($sformatf("extent %0d did not get its configuration op", g));
          expect_alloc[int'(g)]   = 1'b0;
          expect_release[int'(g)] = 1'b0;
        end
      end
    end
    if (command == CmdGetExtent && expected == RcOk) begin
      if (!get_matches(
              int'(first), result, before_state, before_reset, before_hosts, before_shared
          ) && !get_matches(
              int'(first),
              result,
              ms[int'(first)],
              from_reset[int'(first)],
              model_hosts[int'(first)],
              model_shared[int'(first)]
          )) begin
        fail($sformatf(
             "GET_EXTENT %0d gives %h, model state %s before and %s after",
             first,
             result,
             before_state.name(),
             ms[int'(first)].name()
             ));
      end
    end
  endtask

  // One process runs every checked command
  bit     mb_go;
  bit     mb_done;
  int     mb_req_command;
  longint mb_req_first;
  longint mb_req_count;
  int     mb_req_hosts;
  bit     mb_req_shared;
  int     mb_req_override;

  initial begin
    mb_go   = 1'b0;
    mb_done = 1'b0;
    forever begin
      wait (mb_go);
      mb_check_body(mb_req_command, mb_req_first, mb_req_count, mb_req_hosts, mb_req_shared,
                    mb_req_override);
      mb_go   = 1'b0;
      mb_done = 1'b1;
    end
  end

  task automatic mb_check(input int command, input longint first, input longint count,
                          input int hosts, input bit shared, input int expected_override = -2);
    mb_req_command  = command;
    mb_req_first    = first;
    mb_req_count    = count;
    mb_req_hosts    = hosts;
    mb_req_shared   = shared;
    mb_req_override = expected_override;
    mb_done         = 1'b0;
    mb_go           = 1'b1;
    wait (mb_done);
  endtask

  // GET_EXTENT fits a state
  function automatic bit get_matches(int g, logic [31:0] result, model_state_e mstate,
                                     bit reset_origin, logic [7:0] hosts, bit shared);
    extent_state_e state;
    bit ok;
    state = extent_state_e'(result[1:0]);
    case (mstate)
      M_FREE: ok = (state == EXT_FREE);
      M_ALLOCATED: ok = (state == EXT_ALLOCATED);
      M_RELEASING: ok = (state == EXT_RELEASING);
      // Drained extent to SANITIZING
      M_QUEUED:
      ok = (reset_origin || get_start - drained_at[g] > 40) ? (state == EXT_SANITIZING)
                                                            : (state == EXT_RELEASING ||
                                                               state == EXT_SANITIZING);
      M_SANITIZING: ok = (state == EXT_SANITIZING);
      default: ok = 1'b0;
    endcase
    if (mstate == M_FREE || reset_origin) begin
      ok = ok && (result[16:8] == '0);
    end else begin
      ok = ok && (result[15:8] == hosts) && (result[16] == shared);
    end
    if (result[31:17] != '0 || result[7:2] != '0) ok = 1'b0;
    return ok;
  endfunction

  task automatic get_check(input int g);
    mb_check(CmdGetExtent, longint'(g), 1, 0, 1'b0);
  endtask

  // Wait for zeroing to end
  task automatic wait_sanitize_idle(input longint limit);
    bit draining;
    do begin
      draining = 1'b0;
      /*verilator unroll_disable*/
      for (int g = 0; g < TableDepth; g++) begin
        if (drain_due[g] >= 0 && !drain_hold[g]) draining = 1'b1;
      end
      @(posedge clk);
    end while (draining);
    repeat (4) @(posedge clk);
    poll(AddrStatus, 32'h2, 32'h0, limit, "sanitize idle");
    repeat (4) @(posedge clk);
    /*verilator unroll_disable*/
    for (int g = 0; g < TableDepth; g++) begin
      if (FEATURE_DC && ms[g] != M_FREE && ms[g] != M_ALLOCATED) begin
        fail($sformatf("extent %0d in model state %s after zeroing went idle", g, ms[g].name()));
      end
    end
  endtask

  // Reset

  task automatic apply_reset(input int hold_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    /*verilator unroll_disable*/
    for (int h = 0; h < NUM_HOSTS; h++) begin
      /*verilator unroll_disable*/
      for (int d = 0; d < NUM_DECODERS; d++) shadow[h][d] = '{default: '0};
    end
    repeat (hold_cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tests

  `include "tb_config_ras.svh"
  `include "tb_config_regmap.svh"

  task automatic test_reset_values();
    logic [31:0] data;
    $display("test reset_values: identity, build, reset values and access types");

    // Read-only identity and build registers
    read_expect(AddrId, 32'h4C50_4D43, "ID");
    read_expect(AddrVersion, 32'h0001_0000, "VERSION");
    read_expect(AddrBuildSize, {8'(EXTENT_SHIFT), 8'(NUM_DECODERS), 8'(NUM_MEDIA), 8'(NUM_HOSTS)},
                "BUILD_SIZE");
    read_expect(AddrBuildTable, {16'(TRACKER_ENTRIES), 16'(MEDIA_EXTENTS)}, "BUILD_TABLE");
    read_expect(
        AddrBuildFeat, {
        20'd0, 4'(MEDIA_ID_WIDTH), 4'd0, FEATURE_QOS_REG, FEATURE_SCRUB, FEATURE_DC, FEATURE_SF},
        "BUILD_FEATURES");
    read_expect(AddrBuildSf, 32'(SF_ENTRIES), "BUILD_SF");
    apb_write(AddrId, 32'hFFFF_FFFF);
    read_expect(AddrId, 32'h4C50_4D43, "ID after a write");
    apb_write(AddrBuildSize, 32'h0);
    read_expect(AddrBuildSize, {8'(EXTENT_SHIFT), 8'(NUM_DECODERS), 8'(NUM_MEDIA), 8'(NUM_HOSTS)},
                "BUILD_SIZE after a write");

    // Read-write registers with byte strobes
    read_expect(AddrScratch, 32'h0, "SCRATCH reset");
    apb_write(AddrScratch, 32'hA5A5_5A5A);
    read_expect(AddrScratch, 32'hA5A5_5A5A, "SCRATCH");
    apb_write(AddrScratch, 32'h1122_3344, 4'b0101);
    read_expect(AddrScratch, 32'hA522_5A44, "SCRATCH after strobes 0101");
    apb_write(AddrScratch, 32'hFFFF_FFFF, 4'b0000);
    read_expect(AddrScratch, 32'hA522_5A44, "SCRATCH after no strobes");
    read_expect(AddrIrqEnable, 32'h0, "IRQ_ENABLE reset");
    apb_write(AddrIrqEnable, 32'hFFFF_FFFF);
    read_expect(AddrIrqEnable, 32'h3F, "IRQ_ENABLE");
    apb_write(AddrIrqEnable, 32'h0);
    /*verilator unroll_disable*/
    for (int h = 0; h < NUM_HOSTS; h++) begin
      read_expect(AddrWeight + 16'(4 * h), 32'h1, "WEIGHT reset");
      apb_write(AddrWeight + 16'(4 * h), 32'(h + 3));
      read_expect(AddrWeight + 16'(4 * h), 32'((h + 3) & 15), "WEIGHT");
      if (regs_home_weight[h] != 4'(h + 3)) fail("regs_home_weight differs from WEIGHT");
    end
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) begin
      read_expect(AddrCorrected + 16'(4 * m), 32'h0, "CORRECTED reset");
    end
    read_expect(AddrMbCommand, 32'h0, "MB_COMMAND reset");
    /*verilator unroll_disable*/
    for (int a = 0; a < 4; a++) read_expect(AddrMbArg0 + 16'(4 * a), 32'h0, "MB_ARG reset");
    read_expect(AddrMbDoorbell, 32'h0, "MB_DOORBELL read");
    read_expect(AddrMbResult, 32'h0, "MB_RESULT reset");
    read_expect(AddrErrLevel, 32'h0, "ERR_LEVEL reset");
    read_expect(AddrErrRecord0, 32'h0, "ERR_RECORD0 reset");
    read_expect(AddrErrDrops, 32'h0, "ERR_DROPS reset");
    read_expect(AddrErrPop, 32'h0, "ERR_POP read");
    /*verilator unroll_disable*/
    for (int h = 0; h < NUM_HOSTS; h++) begin
      /*verilator unroll_disable*/
      for (int d = 0; d < NUM_DECODERS; d++) begin
        /*verilator unroll_disable*/
        for (int r = 0; r < 12; r++) begin
          read_expect(dec_addr(h, d, 16'(4 * r)), 32'h0, "decoder register reset");
        end
      end
    end

    // Unmapped addresses
    begin
      logic [15:0] unmapped[$];
      unmapped.push_back(16'h0028);
      unmapped.push_back(16'h00FC);
      unmapped.push_back(16'h0220);
      unmapped.push_back(16'h0318);
      unmapped.push_back(16'h0418);
      unmapped.push_back(16'h04FC);
      unmapped.push_back(16'h0FFC);
      unmapped.push_back(16'h2000);
      unmapped.push_back(16'hFFFC);
      unmapped.push_back(dec_addr(0, 0, 16'h30));
      unmapped.push_back(dec_addr(0, 0, 16'h3C));
      if (NUM_HOSTS < MaxHosts) begin
        unmapped.push_back(AddrWeight + 16'(4 * NUM_HOSTS));
        unmapped.push_back(dec_addr(NUM_HOSTS, 0, 16'h0));
      end
      if (NUM_MEDIA < MaxMedia) unmapped.push_back(AddrCorrected + 16'(4 * NUM_MEDIA));
      if (NUM_DECODERS < MaxDecoders) unmapped.push_back(dec_addr(0, NUM_DECODERS, 16'h0));
      foreach (unmapped[i]) begin
        apb_read(unmapped[i], data, 1'b1);
        if (data != 0) fail($sformatf("unmapped %h reads %h", unmapped[i], data));
        apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      end
    end
    read_expect(AddrScratch, 32'hA522_5A44, "SCRATCH after unmapped writes");

    // Corrected-error counters
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) begin
      repeat (m + 1) begin
        @(negedge clk);
        home_regs_corrected[m] = 1'b1;
        @(negedge clk);
        home_regs_corrected[m] = 1'b0;
      end
    end
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) begin
      read_expect(AddrCorrected + 16'(4 * m), 32'(m + 1), "CORRECTED");
    end
  endtask

  // Walk, then zero every extent
  task automatic test_reset_zeroing(input bit measure);
    logic [31:0] data;
    longint start;
    longint elapsed;
    $display("test reset_zeroing: every extent is SANITIZING after reset and zeroed before FREE");
    start = cycle;
    poll(AddrStatus, 32'h1, 32'h1, 4 * TableDepth + 100, "READY after reset");
    if (!cap_port_init_done) fail("cap_port_init_done low with READY set");
    if (FEATURE_DC) begin
      // Last extent zeroed last
      get_check(MEDIA_EXTENTS - 1);
      get_check(TableDepth - 1);
      if (ms[MEDIA_EXTENTS-1] == M_QUEUED) begin
        mb_check(CmdAddExtent, longint'(MEDIA_EXTENTS) - 1, 1, 2, 1'b0, RcBadState);
      end else begin
        fail("zeroing after reset reached the last extent before the first command");
      end
      wait_sanitize_idle(longint'(MEDIA_EXTENTS) * Lines * 4 + 20000);
      elapsed = cycle - start;
      $display("  zeroing after reset took %0d cycles for %0d extents of %0d lines per home",
               elapsed, MEDIA_EXTENTS, Lines);
      if (frees_since_reset != TableDepth) begin
        fail($sformatf("%0d extents freed after reset, expected %0d", frees_since_reset, TableDepth
             ));
      end
      if (measure && elapsed > longint'(MEDIA_EXTENTS) * Lines * 5 / 4 + 2000) begin
        fail($sformatf(
             "zeroing after reset took %0d cycles, homes are not zeroed in parallel", elapsed));
      end
      get_check(MEDIA_EXTENTS - 1);
      apb_read(AddrIrqStatus, data);
      if (!data[1]) fail("SANITIZE_DONE not set after zeroing");
    end else begin
      read_expect(AddrStatus, 32'h1, "STATUS without dynamic capacity");
    end
  endtask

  task automatic test_irq();
    $display("test irq: status, enable and write-one-to-clear");
    apb_write(AddrIrqStatus, 32'hF);
    read_expect(AddrIrqStatus, 32'h0, "IRQ_STATUS after clear");
    apb_write(AddrIrqEnable, 32'hF);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq high with IRQ_STATUS clear");
    mb_check(CmdNop, 0, 0, 0, 1'b0);
    read_expect(AddrIrqStatus, {28'd0, IrqMbDone}, "IRQ_STATUS after a command");
    if (irq !== 1'b1) fail("irq low with MB_DONE set and enabled");
    apb_write(AddrIrqEnable, 32'hE);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq high with MB_DONE masked");
    apb_write(AddrIrqStatus, 32'h1, 4'b0000);
    read_expect(AddrIrqStatus, {28'd0, IrqMbDone}, "IRQ_STATUS after a write without strobes");
    apb_write(AddrIrqStatus, 32'hE);
    read_expect(AddrIrqStatus, {28'd0, IrqMbDone}, "IRQ_STATUS after clearing other bits");
    apb_write(AddrIrqStatus, 32'h1);
    read_expect(AddrIrqStatus, 32'h0, "IRQ_STATUS after clearing MB_DONE");
    apb_write(AddrIrqEnable, 32'h0);
  endtask

  task automatic test_mailbox();
    int rc;
    logic [31:0] result;
    int last;
    $display("test mailbox: every command and return code");
    last = TableDepth - 1;

    mb_check(CmdNop, 0, 0, 0, 1'b0);
    mb_check(32'h04, 0, 1, 1, 1'b0);
    mb_check(32'hFF, 0, 1, 1, 1'b0);
    mb_check(CmdAddExtent, 0, 0, 1, 1'b0);
    mb_check(CmdAddExtent, 0, 1, 0, 1'b0);
    if (NUM_HOSTS > 1) mb_check(CmdAddExtent, 0, 1, 3, 1'b0);
    if (NUM_HOSTS < MaxHosts) mb_check(CmdAddExtent, 0, 1, 1 << NUM_HOSTS, 1'b0);
    mb_check(CmdReleaseExtent, 0, 0, 0, 1'b0);
    mb_check(CmdAddExtent, longint'(TableDepth), 1, 1, 1'b0);
    mb_check(CmdAddExtent, longint'(last), 2, 1, 1'b0);
    mb_check(CmdAddExtent, 1, 64'hFFFF_FFFF, 1, 1'b0);
    mb_check(CmdReleaseExtent, longint'(TableDepth) + 7, 1, 0, 1'b0);
    mb_check(CmdGetExtent, longint'(TableDepth), 1, 0, 1'b0);
    mb_check(CmdGetExtent, 64'hFFFF_FFFF, 1, 0, 1'b0);

    // First failing check decides
    mb_check(CmdAddExtent, longint'(TableDepth), 0, 1, 1'b0);
    mb_check(CmdAddExtent, longint'(TableDepth), 1, 0, 1'b0);
    mb_check(32'h05, longint'(TableDepth), 0, 0, 1'b0);
    if (!FEATURE_DC) return;

    // Allocation and the state checks
    mb_check(CmdAddExtent, 2, 3, 1, 1'b0);
    /*verilator unroll_disable*/
    for (int g = 1; g <= 5; g++) get_check(g);
    mb_check(CmdAddExtent, 0, 3, 2, 1'b0);
    get_check(0);
    get_check(1);
    mb_check(CmdAddExtent, 4, 1, 2, 1'b1);
    mb_check(CmdAddExtent, longint'(last), 1, (1 << NUM_HOSTS) - 1, 1'b1);
    get_check(last);
    mb_check(CmdReleaseExtent, 0, 3, 0, 1'b0);
    mb_check(CmdReleaseExtent, 6, 1, 0, 1'b0);
    get_check(0);
    get_check(2);
    mb_check(CmdReleaseExtent, 3, 2, 0, 1'b0);
    get_check(3);
    get_check(4);
    mb_check(CmdReleaseExtent, 3, 2, 0, 1'b0);
    wait_sanitize_idle(longint'(Lines) * 8 + 5000);
    mb_check(CmdReleaseExtent, 2, 1, 0, 1'b0);
    mb_check(CmdReleaseExtent, longint'(last), 1, 0, 1'b0);
    wait_sanitize_idle(longint'(Lines) * 8 + 5000);
    /*verilator unroll_disable*/
    for (int g = 0; g < TableDepth; g++) get_check(g);

    // Busy doorbell, copied command
    apb_write(AddrMbCommand, 32'(CmdAddExtent));
    apb_write(AddrMbArg0, 32'(TableDepth - 8));
    apb_write(AddrMbArg0 + 4, 32'h8);
    apb_write(AddrMbArg0 + 8, 32'h1);
    apb_write(AddrMbArg0 + 12, 32'h0);
    /*verilator unroll_disable*/
    for (int g = TableDepth - 8; g < TableDepth; g++) begin
      expect_alloc[g] = 1'b1;
      model_hosts[g]  = 8'h1;
      model_shared[g] = 1'b0;
    end
    cfg_ready_pct = 10;
    apb_write(AddrMbDoorbell, 32'h1);
    apb_write(AddrMbDoorbell, 32'h1, 4'hF, 1'b1);
    apb_write(AddrMbArg0, 32'h0);
    apb_write(AddrMbDoorbell, 32'h0);
    poll(AddrMbStatus, 32'h1, 32'h0, 5000, "mailbox idle");
    cfg_ready_pct = 70;
    apb_read(AddrMbStatus, result);
    if (result[15:8] != MB_RC_OK)
      fail($sformatf("ADD code %0d after a rejected doorbell", result[15:8]));
    /*verilator unroll_disable*/
    for (int g = TableDepth - 8; g < TableDepth; g++) begin
      if (expect_alloc[g]) fail($sformatf("extent %0d not allocated", g));
      get_check(g);
    end
    mb_check(CmdReleaseExtent, longint'(TableDepth) - 8, 8, 0, 1'b0);
    wait_sanitize_idle(longint'(Lines) * 16 + 5000);
    mb_run(CmdGetExtent, 32'(TableDepth - 1), 0, 0, 0, rc, result);
    if (rc != RcOk || result[1:0] != EXT_FREE) fail("extent not FREE after release");
  endtask

  // Release with requests in flight
  task automatic test_release_in_flight();
    logic [31:0] data;
    int g;
    int free_before;
    $display("test release_in_flight: drain, zeroing and FREE after reads complete");
    g = 1 * MEDIA_EXTENTS + 2;
    if (g >= TableDepth) g = 2;
    mb_check(CmdAddExtent, longint'(g), 1, 3, 1'b1);
    /*verilator unroll_disable*/
    for (int l = 0; l < Lines; l++) mem_tag[g*Lines+l] = 8'h11;
    apb_write(AddrIrqStatus, 32'hF);
    drain_hold[g] = 1'b1;
    mb_check(CmdReleaseExtent, longint'(g), 1, 0, 1'b0);
    repeat (300) @(posedge clk);
    if (ms[g] != M_RELEASING) fail("extent left RELEASING while its reads were in flight");
    get_check(g);
    mb_check(CmdAddExtent, longint'(g), 1, 1, 1'b0, RcBadState);
    mb_check(CmdReleaseExtent, longint'(g), 1, 0, 1'b0, RcBadState);
    apb_read(AddrIrqStatus, data);
    if (data[1]) fail("SANITIZE_DONE set before the drain");
    free_before   = free_ops;
    drain_hold[g] = 1'b0;
    wait_sanitize_idle(longint'(Lines) * 4 + 2000);
    if (free_ops != free_before + 1) fail("released extent not freed once");
    get_check(g);
    apb_read(AddrIrqStatus, data);
    if (!data[1]) fail("SANITIZE_DONE not set after zeroing");
    apb_write(AddrIrqStatus, 32'h2);
    mb_check(CmdAddExtent, longint'(g), 1, 1, 1'b0);
    /*verilator unroll_disable*/
    for (int l = 0; l < Lines; l++) begin
      if (mem_tag[g*Lines+l] != 0) begin
        fail("new owner of a released extent can see old data");
        break;
      end
    end
    mb_check(CmdReleaseExtent, longint'(g), 1, 0, 1'b0);
    wait_sanitize_idle(longint'(Lines) * 4 + 2000);

    // Waiting drain reads SANITIZING
    mb_check(CmdAddExtent, longint'(g), 2, 1, 1'b0);
    mb_check(CmdReleaseExtent, longint'(g), 2, 0, 1'b0);
    repeat (drain_delay_max + 60) @(posedge clk);
    if (!(ms[g] == M_QUEUED || ms[g+1] == M_QUEUED)) fail("no extent waits behind another");
    get_check(g);
    get_check(g + 1);
    wait_sanitize_idle(longint'(Lines) * 6 + 2000);
  endtask

  // Program and mirror a decoder
  task automatic dec_program(input int h, input int d, input logic [HpaW-1:0] base,
                             input logic [HpaW-1:0] size, input logic [MaxLocalAddrW-1:0] dpa,
                             input ways_e ways, input gran_e gran,
                             input logic [MaxWays-1:0][MediaW-1:0] targets);
    logic [63:0] flat;
    flat = targets;
    apb_write(dec_addr(h, d, DecHpaBaseLo), base[31:0]);
    apb_write(dec_addr(h, d, DecHpaBaseHi), 32'(base[HpaW-1:32]));
    apb_write(dec_addr(h, d, DecHpaSizeLo), size[31:0]);
    apb_write(dec_addr(h, d, DecHpaSizeHi), 32'(size[HpaW-1:32]));
    apb_write(dec_addr(h, d, DecDpaBaseLo), dpa[31:0]);
    apb_write(dec_addr(h, d, DecDpaBaseHi), 32'(dpa[MaxLocalAddrW-1:32]));
    apb_write(dec_addr(h, d, DecWays), 32'(ways));
    apb_write(dec_addr(h, d, DecGran), 32'(gran));
    apb_write(dec_addr(h, d, DecTargetsLo), flat[31:0]);
    apb_write(dec_addr(h, d, DecTargetsHi), flat[63:32]);
    shadow[h][d].hpa_base = base;
    shadow[h][d].hpa_size = size;
    shadow[h][d].dpa_base = dpa;
    shadow[h][d].ways     = ways;
    shadow[h][d].gran     = gran;
    shadow[h][d].targets  = targets;
    read_expect(dec_addr(h, d, DecHpaBaseHi), 32'(base[HpaW-1:32]), "HPA_BASE_HI");
    read_expect(dec_addr(h, d, DecDpaBaseHi), 32'(dpa[MaxLocalAddrW-1:32]), "DPA_BASE_HI");
    read_expect(dec_addr(h, d, DecTargetsHi), flat[63:32], "TARGETS_HI");
  endtask

  // Write CONTROL and wait
  task automatic dec_control(input int h, input int d, input bit commit, input bit lock,
                             output logic [31:0] status);
    longint start;
    apb_write(dec_addr(h, d, DecControl), {30'd0, lock, commit});
    start = cycle;
    forever begin
      apb_read(dec_addr(h, d, DecStatus), status);
      if (!status[2]) break;
      if (cycle - start > 20000) begin
        fail("decoder stays busy");
        break;
      end
    end
  endtask

  task automatic dec_expect(input int h, input int d, input bit commit, input bit lock,
                            input bit exp_committed, input bit exp_locked,
                            input dec_status_e exp_status, input string what);
    logic [31:0] status;
    dec_control(h, d, commit, lock, status);
    if (status[0] != exp_committed || status[1] != exp_locked ||
        dec_status_e'(status[11:8]) != exp_status) begin
      fail($sformatf(
           "%s: DEC_STATUS %h, expected committed %0d locked %0d status %s",
           what,
           status,
           exp_committed,
           exp_locked,
           exp_status.name()
           ));
    end
    if (status[0] != committed[h][d]) fail($sformatf("%s: decoder model disagrees", what));
    read_expect(dec_addr(h, d, DecControl), {30'd0, exp_locked, exp_committed}, what);
    locked[h][d] = exp_locked;
  endtask

  function automatic logic [MaxWays-1:0][MediaW-1:0] target_list(int first_port);
    logic [MaxWays-1:0][MediaW-1:0] list;
    /*verilator unroll_disable*/
    for (int i = 0; i < MaxWays; i++) list[i] = MediaW'((first_port + i) % NUM_MEDIA);
    return list;
  endfunction

  task automatic test_decoders();
    logic [31:0] data;
    logic [HpaW-1:0] extent;
    int h;
    int commands_before;
    $display("test decoders: commit, lock, read-only fields and busy");
    extent = HpaW'(1) << EXTENT_SHIFT;
    h = NUM_HOSTS - 1;

    // Commit and read-only fields
    dec_program(0, 0, 4 * extent, 2 * extent, 0, WAYS_1, GRAN_4K, target_list(0));
    dec_expect(0, 0, 1'b1, 1'b0, 1'b1, 1'b0, DEC_ST_OK, "commit");
    apb_write(dec_addr(0, 0, DecHpaBaseLo), 32'h1234_0000);
    apb_write(dec_addr(0, 0, DecWays), 32'h8);
    read_expect(dec_addr(0, 0, DecHpaBaseLo), shadow[0][0].hpa_base[31:0],
                "HPA_BASE_LO of a committed decoder");
    read_expect(dec_addr(0, 0, DecWays), 32'(WAYS_1), "WAYS of a committed decoder");
    dec_expect(0, 0, 1'b1, 1'b0, 1'b1, 1'b0, DEC_ST_OK, "commit of a committed decoder");

    // Uncommit, then a failing commit
    dec_expect(0, 0, 1'b0, 1'b0, 1'b0, 1'b0, DEC_ST_OK, "uncommit");
    dec_program(0, 0, 4 * extent + 64, 2 * extent, 0, WAYS_1, GRAN_4K, target_list(0));
    dec_expect(0, 0, 1'b1, 1'b0, 1'b0, 1'b0, DEC_ST_ALIGN, "misaligned commit");
    apb_write(dec_addr(0, 0, DecHpaBaseLo), 32'(4 * extent));
    shadow[0][0].hpa_base = 4 * extent;
    read_expect(dec_addr(0, 0, DecHpaBaseLo), 32'(4 * extent), "field after a failed commit");

    // Commit with lock, uncommit refused
    dec_program(h, NUM_DECODERS - 1, 8 * extent, extent, 0, WAYS_1, GRAN_256B, target_list(0));
    dec_expect(h, NUM_DECODERS - 1, 1'b1, 1'b1, 1'b1, 1'b1, DEC_ST_OK, "commit with lock");
    commands_before = dec_commands;
    dec_expect(h, NUM_DECODERS - 1, 1'b0, 1'b0, 1'b1, 1'b1, DEC_ST_LOCKED, "uncommit of locked");
    if (dec_commands != commands_before) fail("uncommit of a locked decoder reached the decoder");
    apb_write(dec_addr(h, NUM_DECODERS - 1, DecHpaSizeLo), 32'h0);
    read_expect(dec_addr(h, NUM_DECODERS - 1, DecHpaSizeLo), 32'(extent),
                "HPA_SIZE_LO of a locked decoder");

    // Lock a committed decoder
    dec_expect(0, 0, 1'b1, 1'b0, 1'b1, 1'b0, DEC_ST_OK, "commit again");
    dec_expect(0, 0, 1'b1, 1'b1, 1'b1, 1'b1, DEC_ST_OK, "lock a committed decoder");
    dec_expect(0, 0, 1'b0, 1'b1, 1'b1, 1'b1, DEC_ST_LOCKED, "uncommit of locked with LOCK");

    // CONTROL during a command
    if (NUM_DECODERS > 1) begin
      dec_delay_min = 200;
      dec_delay_max = 260;
      dec_program(1 % NUM_HOSTS, 1, 16 * extent, extent, 0, WAYS_1, GRAN_256B, target_list(0));
      dec_program(1 % NUM_HOSTS, 0, 20 * extent, extent, 0, WAYS_1, GRAN_256B, target_list(0));
      apb_write(dec_addr(1 % NUM_HOSTS, 1, DecControl), 32'h1);
      apb_read(dec_addr(1 % NUM_HOSTS, 1, DecStatus), data);
      if (!data[2]) fail("decoder not busy right after CONTROL");
      apb_write(dec_addr(1 % NUM_HOSTS, 0, DecControl), 32'h1, 4'hF, 1'b1);
      apb_write(dec_addr(1 % NUM_HOSTS, 1, DecHpaBaseLo), 32'h0);
      poll(dec_addr(1 % NUM_HOSTS, 1, DecStatus), 32'h4, 32'h0, 2000, "decoder idle");
      read_expect(dec_addr(1 % NUM_HOSTS, 1, DecHpaBaseLo), 32'(16 * extent),
                  "field written while busy");
      read_expect(dec_addr(1 % NUM_HOSTS, 0, DecControl), 32'h0, "rejected CONTROL write");
      dec_delay_min = 1;
      dec_delay_max = 6;
      dec_expect(1 % NUM_HOSTS, 1, 1'b0, 1'b0, 1'b0, 1'b0, DEC_ST_OK, "uncommit idle host");
    end
  endtask

  // Refused uncommit
  task automatic test_uncommit_shared();
    logic [HpaW-1:0] extent;
    int ports;
    int g_in;
    int g_out;
    int commands_before;
    $display("test uncommit_shared: uncommit over a live shared extent is refused");
    if (!FEATURE_DC || NUM_MEDIA < 2 || NUM_DECODERS < 3) begin
      $display("  skipped: needs dynamic capacity, 2 media ports and 3 decoders");
      return;
    end
    extent = HpaW'(1) << EXTENT_SHIFT;
    ports  = (NUM_MEDIA >= 3) ? 3 : 2;

    // Decoder 2 range
    dec_program(0, 2, 32 * extent, 2 * ports * extent, MaxLocalAddrW'(2 * extent),
                (ports == 3) ? WAYS_3 : WAYS_2,
                GRAN_256B, target_list(0));
    dec_expect(0, 2, 1'b1, 1'b0, 1'b1, 1'b0, DEC_ST_OK, "commit ranged decoder");

    // Shared extent in range
    g_in = (ports - 1) * MEDIA_EXTENTS + 3;
    mb_check(CmdAddExtent, longint'(g_in), 1, 3, 1'b1);
    commands_before = dec_commands;
    dec_expect(0, 2, 1'b0, 1'b0, 1'b1, 1'b0, DEC_ST_SHARED_BUSY, "uncommit over a shared extent");
    if (dec_commands != commands_before) fail("refused uncommit reached the decoder");

    // Extents that do not block
    g_out = (ports - 1) * MEDIA_EXTENTS + 4;
    mb_check(CmdAddExtent, 2, 1, 1, 1'b0);
    mb_check(CmdAddExtent, longint'(g_out), 1, 3, 1'b1);
    drain_hold[g_in] = 1'b1;
    mb_check(CmdReleaseExtent, longint'(g_in), 1, 0, 1'b0);
    dec_expect(0, 2, 1'b0, 1'b0, 1'b1, 1'b0, DEC_ST_SHARED_BUSY,
               "uncommit over a RELEASING extent");
    drain_hold[g_in] = 1'b0;
    wait_sanitize_idle(longint'(Lines) * 4 + 2000);
    dec_expect(0, 2, 1'b0, 1'b0, 1'b0, 1'b0, DEC_ST_OK, "uncommit after the extent is FREE");
    if (dec_uncommits == 0) fail("no uncommit reached the decoder");

    // Clean up
    mb_check(CmdReleaseExtent, 2, 1, 0, 1'b0);
    mb_check(CmdReleaseExtent, longint'(g_out), 1, 0, 1'b0);
    wait_sanitize_idle(longint'(Lines) * 4 + 2000);
  endtask

  // One record per producer
  task automatic produce(input logic [NumProducers-1:0] which, input int unsigned serial_base,
                         ref err_rec_t log_rec[$], ref int log_prod[$]);
    @(negedge clk);
    /*verilator unroll_disable*/
    for (int p = 0; p < NumProducers; p++) begin
      if (which[p]) begin
        prod_valid[p] = 1'b1;
        prod_rec[p]   = make_record(p, serial_base + p);
        log_rec.push_back(prod_rec[p]);
        log_prod.push_back(p);
      end
    end
    @(negedge clk);
    prod_valid = '0;
  endtask

  // Pop one record over APB
  task automatic pop_record(output err_rec_t rec, output bit valid);
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] w2;
    apb_read(AddrErrRecord0, w0);
    apb_read(AddrErrRecord1, w1);
    apb_read(AddrErrRecord2, w2);
    valid      = w0[31];
    rec.source = err_source_e'(w0[3:0]);
    rec.kind   = err_type_e'(w0[7:4]);
    rec.host   = w0[10:8];
    rec.tag    = w0[23:12];
    rec.port   = w0[27:24];
    rec.addr   = {w2[19:0], w1};
    apb_write(AddrErrPop, 32'h1);
  endtask

  task automatic test_error_records();
    err_rec_t        sent         [           $];
    int              sent_prod    [           $];
    err_rec_t        rec;
    bit              valid;
    logic     [31:0] data;
    logic     [31:0] drops_before;
    int              last_serial  [NumProducers];
    int              received;
    int              extra;
    $display("test error_records: order, drops, level and interrupt");
    apb_write(AddrIrqStatus, 32'hF);
    apb_read(AddrErrDrops, drops_before);

    // Per-producer order
    /*verilator unroll_disable*/
    for (int p = 0; p < NumProducers; p++) begin
      produce(NumProducers'(1) << p, 100, sent, sent_prod);
      @(negedge clk);
    end
    repeat (4) @(posedge clk);
    read_expect(AddrErrLevel, 32'(NumProducers), "ERR_LEVEL after one record per producer");
    apb_read(AddrIrqStatus, data);
    if (data[3:2] != 2'b01) fail($sformatf("IRQ_STATUS %h after records without drops", data));
    apb_write(AddrIrqStatus, 32'h4);
    read_expect(AddrIrqStatus, 32'h4, "ERR_NONEMPTY while records wait");
    foreach (sent[i]) begin
      pop_record(rec, valid);
      if (!valid || rec != sent[i]) begin
        fail($sformatf("record %0d is %h valid %0d, expected %h", i, rec, valid, sent[i]));
      end
    end
    read_expect(AddrErrLevel, 32'h0, "ERR_LEVEL after popping");
    read_expect(AddrErrRecord0, 32'h0, "ERR_RECORD0 of an empty FIFO");
    apb_write(AddrErrPop, 32'h1);
    read_expect(AddrErrLevel, 32'h0, "ERR_LEVEL after popping an empty FIFO");
    apb_write(AddrIrqStatus, 32'h4);
    read_expect(AddrIrqStatus, 32'h0, "IRQ_STATUS after the FIFO emptied");
    read_expect(AddrErrDrops, drops_before, "ERR_DROPS without drops");

    // Second records dropped
    sent.delete();
    sent_prod.delete();
    @(negedge clk);
    /*verilator unroll_disable*/
    for (int p = 0; p < NumProducers; p++) begin
      prod_valid[p] = 1'b1;
      prod_rec[p]   = make_record(p, 1000 + p);
      sent.push_back(prod_rec[p]);
      sent_prod.push_back(p);
    end
    @(negedge clk);
    /*verilator unroll_disable*/
    for (int p = 0; p < NumProducers; p++) begin
      prod_rec[p] = make_record(p, 2000 + p);
      sent.push_back(prod_rec[p]);
      sent_prod.push_back(p);
    end
    @(negedge clk);
    prod_valid = '0;
    repeat (NumProducers + 8) @(posedge clk);
    read_expect(AddrErrDrops, drops_before + 32'(NumProducers - 1), "ERR_DROPS after a burst");
    read_expect(AddrErrLevel, 32'(NumProducers + 1), "ERR_LEVEL after a burst");
    apb_read(AddrIrqStatus, data);
    if (!data[3]) fail("ERR_DROP not set after drops");
    /*verilator unroll_disable*/
    for (int p = 0; p < NumProducers; p++) last_serial[p] = 0;
    received = 0;
    extra = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < NumProducers + 1; i++) begin
      int p;
      int serial;
      pop_record(rec, valid);
      p = int'(rec.tag);
      serial = int'(rec.addr[31:0]);
      if (!valid || p >= NumProducers || rec != make_record(
              p, serial
          ) || (serial != 1000 + p && serial != 2000 + p)) begin
        fail($sformatf("burst record %h was never produced", rec));
        continue;
      end
      if (serial <= last_serial[p]) fail($sformatf("producer %0d records out of order", p));
      last_serial[p] = serial;
      if (serial >= 2000) extra++;
      received++;
    end
    if (extra != 1) fail($sformatf("%0d second records kept, expected 1", extra));
    /*verilator unroll_disable*/
    for (int p = 0; p < NumProducers; p++) begin
      if (last_serial[p] == 0) fail($sformatf("first record of producer %0d lost", p));
    end

    // Full FIFO drops
    apb_write(AddrIrqStatus, 32'hF);
    apb_read(AddrErrDrops, drops_before);
    sent.delete();
    sent_prod.delete();
    /*verilator unroll_disable*/
    for (int i = 0; i < 40; i++) begin
      produce(NumProducers'(1) << (NumProducers - 1), 3000 + i, sent, sent_prod);
    end
    repeat (6) @(posedge clk);
    read_expect(AddrErrLevel, 32'd32, "ERR_LEVEL of a full FIFO");
    read_expect(AddrErrDrops, drops_before + 32'd8, "ERR_DROPS after overflow");
    /*verilator unroll_disable*/
    for (int i = 0; i < 32; i++) begin
      pop_record(rec, valid);
      if (!valid || rec != sent[i]) fail($sformatf("record %0d after overflow is %h", i, rec));
    end
    read_expect(AddrErrLevel, 32'h0, "ERR_LEVEL after draining");
    apb_write(AddrIrqStatus, 32'hF);
    read_expect(AddrIrqStatus, 32'h0, "IRQ_STATUS after clearing");
  endtask

  // Random mailbox traffic
  task automatic test_random_mailbox(input int operations);
    int skipped;
    $display("test random_mailbox: %0d random commands", operations);
    if (!FEATURE_DC) return;
    skipped = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < operations; i++) begin
      int kind;
      int first;
      int count;
      int hosts;
      bit shared;
      kind = $urandom_range(0, 9);
      first = $urandom_range(0, TableDepth + 1);
      count = $urandom_range(0, 5);
      hosts = $urandom_range(0, (1 << NUM_HOSTS) - 1);
      shared = 1'($urandom_range(0, 1));
      cfg_ready_pct = $urandom_range(20, 100);
      bg_ready_pct = $urandom_range(20, 100);
      if (kind < 4) begin
        if (predict_rc(CmdAddExtent, longint'(first), longint'(count), hosts, shared) ==
            RcAmbiguous) begin
          skipped++;
          continue;
        end
        mb_check(CmdAddExtent, longint'(first), longint'(count), hosts, shared);
      end else if (kind < 7) begin
        mb_check(CmdReleaseExtent, longint'(first), longint'(count), 0, 1'b0);
      end else if (kind < 9) begin
        if (first < TableDepth && ms[first] != M_FREE && ms[first] != M_ALLOCATED) begin
          skipped++;
          continue;
        end
        get_check(first);
      end else begin
        repeat ($urandom_range(0, 3 * Lines)) @(posedge clk);
      end
    end
    $display("  skipped %0d commands whose outcome depends on zeroing progress", skipped);
    cfg_ready_pct = 70;
    bg_ready_pct  = 80;
    wait_sanitize_idle(longint'(TableDepth) * Lines * 2 + 20000);
    /*verilator unroll_disable*/
    for (int g = 0; g < TableDepth; g++) get_check(g);
  endtask

  // Reset with extents in use
  task automatic test_reset_stale_data();
    int victim;
    int releasing;
    int sanitizing;
    int rc;
    logic [31:0] result;
    $display("test reset_stale_data: a reset never hands old data to a new owner");
    if (!FEATURE_DC) return;
    victim = 5 % TableDepth;
    releasing = (victim + MEDIA_EXTENTS + 1) % TableDepth;
    sanitizing = (victim + 2 * MEDIA_EXTENTS + 3) % TableDepth;
    mb_check(CmdAddExtent, longint'(victim), 1, 2, 1'b0);
    if (releasing != victim) mb_check(CmdAddExtent, longint'(releasing), 1, 1, 1'b1);
    if (sanitizing != victim && sanitizing != releasing) begin
      mb_check(CmdAddExtent, longint'(sanitizing), 1, 1, 1'b0);
    end
    /*verilator unroll_disable*/
    for (int l = 0; l < Lines; l++) begin
      mem_tag[victim*Lines+l]     = 8'h21;
      mem_tag[releasing*Lines+l]  = 8'h22;
      mem_tag[sanitizing*Lines+l] = 8'h23;
    end
    if (releasing != victim) begin
      drain_hold[releasing] = 1'b1;
      mb_check(CmdReleaseExtent, longint'(releasing), 1, 0, 1'b0);
    end
    if (sanitizing != victim && sanitizing != releasing) begin
      mb_check(CmdReleaseExtent, longint'(sanitizing), 1, 0, 1'b0);
      while (zero_count[sanitizing] < Lines / 2) @(posedge clk);
    end

    // Reset, media kept
    $display("  reset with extent %0d allocated, %0d releasing, %0d half zeroed", victim,
             releasing, sanitizing);
    bg_ready_pct  = 100;
    cfg_ready_pct = 100;
    apply_reset(3);
    test_reset_zeroing(1'b1);
    bg_ready_pct  = 80;
    cfg_ready_pct = 70;
    mb_check(CmdAddExtent, longint'(victim), 1, (NUM_HOSTS >= 3) ? 4 : 1, 1'b0);
    /*verilator unroll_disable*/
    for (int l = 0; l < Lines; l++) begin
      if (mem_tag[victim * Lines + l] != 0 || mem_tag[releasing * Lines + l] != 0 ||
          mem_tag[sanitizing * Lines + l] != 0) begin
        fail("old data left in an extent after reset");
        break;
      end
    end
    mb_run(CmdGetExtent, 32'(victim), 0, 0, 0, rc, result);
    if (rc != RcOk || result[1:0] != EXT_ALLOCATED) fail("victim extent not re-added");
    mb_check(CmdReleaseExtent, longint'(victim), 1, 0, 1'b0);
    wait_sanitize_idle(longint'(Lines) * 4 + 2000);
  endtask

  // Doorbell before the walk
  task automatic test_doorbell_before_ready();
    logic [31:0] data;
    $display("test doorbell_before_ready: access in the first cycles after reset");
    apb_read(AddrStatus, data);
    if (FEATURE_DC && data[0]) begin
      fail("READY set right after reset");
    end
    if (FEATURE_DC && !data[0]) begin
      apb_write(AddrMbDoorbell, 32'h1, 4'hF, 1'b1);
      read_expect(AddrMbStatus, 32'h0, "MB_STATUS before READY");
    end
  endtask

  string dump_path;

  initial begin
    errors = 0;
    rst_n = 1'b0;
    u_apb.gap_max = 1;
    $display("tb_config: %0d hosts, %0d media, %0d decoders, %0d extents of %0d lines, DC %0d",
             NUM_HOSTS, NUM_MEDIA, NUM_DECODERS, MEDIA_EXTENTS, Lines, FEATURE_DC);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Register map dump only
    if ($value$plusargs("REG_DUMP=%s", dump_path)) begin
      dump_registers(dump_path);
      if (errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "tb_config");
    end

    test_doorbell_before_ready();
    test_reset_values();
    test_reset_zeroing(1'b0);
    test_irq();
    test_mailbox();
    if (FEATURE_DC) test_release_in_flight();
    test_decoders();
    test_uncommit_shared();
    test_error_records();
    test_random_mailbox(150);
    test_reset_stale_data();
    test_drop_counting();
    test_thresholds();
    test_scrub();
    test_irq_sources();
    test_apb_reset();

    $display("tb_config: %0d cycles, %0d configuration ops, %0d zero writes, %0d decoder commands",
             cycle, cfg_ops, zero_writes, dec_commands);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "tb_config");
    end
  end

endmodule
