// Home slice testbench

module tb_home
  import lpc_pkg::*;
#(
  parameter int unsigned NUM_HOSTS       = 3,
  parameter int unsigned NUM_MEDIA       = 1,
  parameter int unsigned TRACKER_ENTRIES = 64,
  parameter int unsigned MEDIA_EXTENTS   = 16,
  parameter int unsigned EXTENT_SHIFT    = 14,
  parameter int unsigned MEDIA_ID_WIDTH  = 4,
  parameter int unsigned READ_BUF_SLOTS  = 64,
  parameter bit          FEATURE_DC      = 1'b1,
  parameter bit          FEATURE_SF      = 1'b0,
  parameter int unsigned SF_ENTRIES      = 4096,
  parameter int unsigned RANDOM_OPS      = 4000
);

  localparam int unsigned AxiAddrW = EXTENT_SHIFT + $clog2(MEDIA_EXTENTS);
  localparam int unsigned ExtentLines = 1 << (EXTENT_SHIFT - LineOffsetW);
  localparam int unsigned HostDepth = 2;
  localparam int unsigned HostLimit = 24;
  localparam int unsigned MaxTxns = 32768;
  localparam longint WatchdogCycles = 300000;
  localparam int unsigned ArBudget = 4;
  // Shared read allowance
  localparam int unsigned SharedArBudget = ArBudget + 2;
  localparam int unsigned SfSets = SF_ENTRIES / NUM_MEDIA / SfWays;
  localparam int unsigned DrsBudget = 3;
  localparam int unsigned ReqEntries = home_entries(TRACKER_ENTRIES, NUM_MEDIA);
  localparam int unsigned FlightTarget = (READ_BUF_SLOTS < ReqEntries) ? READ_BUF_SLOTS : ReqEntries;
  localparam int unsigned FlightRounds = 5;
  localparam int unsigned FlightQuiet = 200;

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Home ports
  logic       [     NUM_HOSTS-1:0]      xbar_home_req_valid;
  dec_req_t   [     NUM_HOSTS-1:0]      xbar_home_req;
  logic       [     NUM_HOSTS-1:0]      home_xbar_req_pop;
  logic       [     NUM_HOSTS-1:0]      xbar_home_birsp_valid;
  birsp_msg_t [     NUM_HOSTS-1:0]      xbar_home_birsp;
  logic       [     NUM_HOSTS-1:0]      home_xbar_birsp_pop;
  logic                                 home_xbar_ndr_valid;
  ndr_msg_t                             home_xbar_ndr;
  logic       [     NUM_HOSTS-1:0]      xbar_home_ndr_ready;
  logic                                 home_xbar_drs_valid;
  drs_msg_t                             home_xbar_drs;
  logic       [     NUM_HOSTS-1:0]      xbar_home_drs_ready;
  logic                                 home_xbar_bireq_valid;
  bireq_msg_t                           home_xbar_bireq;
  logic       [     NUM_HOSTS-1:0]      xbar_home_bireq_ready;
  logic                                 cap_home_cfg_valid;
  cfg_op_t                              cap_home_cfg;
  logic                                 home_cap_cfg_ready;
  logic                                 home_cap_drain_valid;
  logic       [  ExtentIndexW-1:0]      home_cap_drain_extent;
  logic                                 san_home_bg_valid;
  bg_op_t                               san_home_bg;
  logic                                 home_san_bg_ready;
  logic                                 home_san_done_valid;
  bg_done_t                             home_san_done;
  logic       [     NUM_HOSTS-1:0][3:0] regs_home_weight;
  qos_host_cfg_t [NUM_HOSTS-1:0]        regs_home_qos;
  logic                                 home_ras_drop;
  logic       [               1:0]      home_ras_err_valid;
  err_rec_t   [               1:0]      home_ras_err;
  logic                                 home_regs_corrected;
  logic [NUM_HOSTS-1:0][QuotaW-1:0]     tracker_quota = '1;
  logic [NUM_HOSTS-1:0][RbufQuotaW-1:0] rbuf_quota = '1;
  localparam int unsigned TrackerReserveReset =
      reserve_reset(home_entries(TRACKER_ENTRIES, NUM_MEDIA), NUM_HOSTS);
  localparam int unsigned RbufReserveReset = reserve_reset(READ_BUF_SLOTS, NUM_HOSTS);
  logic [NUM_HOSTS-1:0][QuotaW-1:0]     tracker_reserve = {NUM_HOSTS{QuotaW'(TrackerReserveReset)}};
  logic [NUM_HOSTS-1:0][RbufQuotaW-1:0] rbuf_reserve = {NUM_HOSTS{RbufQuotaW'(RbufReserveReset)}};
  bit                                   drs_hold [NUM_HOSTS];
  bit                                   ndr_hold [NUM_HOSTS];
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_qos
    assign regs_home_qos[h].tracker_quota   = tracker_quota[h];
    assign regs_home_qos[h].rbuf_quota      = rbuf_quota[h];
    assign regs_home_qos[h].tracker_reserve = tracker_reserve[h];
    assign regs_home_qos[h].rbuf_reserve    = rbuf_reserve[h];
    assign regs_home_qos[h].weight          = regs_home_weight[h];
  end

  logic                                 media_awvalid;
  logic                                 media_awready;
  logic       [MEDIA_ID_WIDTH-1:0]      media_awid;
  logic       [      AxiAddrW-1:0]      media_awaddr;
  logic       [               7:0]      media_awlen;
  logic       [               2:0]      media_awsize;
  logic       [               1:0]      media_awburst;
  logic                                 media_wvalid;
  logic                                 media_wready;
  logic       [         DataW-1:0]      media_wdata;
  logic       [         MaskW-1:0]      media_wstrb;
  logic                                 media_wlast;
  logic                                 media_wuser;
  logic                                 media_bvalid;
  logic                                 media_bready;
  logic       [MEDIA_ID_WIDTH-1:0]      media_bid;
  logic       [               1:0]      media_bresp;
  logic                                 media_arvalid;
  logic                                 media_arready;
  logic       [MEDIA_ID_WIDTH-1:0]      media_arid;
  logic       [      AxiAddrW-1:0]      media_araddr;
  logic       [               7:0]      media_arlen;
  logic       [               2:0]      media_arsize;
  logic       [               1:0]      media_arburst;
  logic                                 media_rvalid;
  logic                                 media_rready;
  logic       [MEDIA_ID_WIDTH-1:0]      media_rid;
  logic       [         DataW-1:0]      media_rdata;
  logic       [               1:0]      media_rresp;
  logic                                 media_rlast;
  logic       [               1:0]      media_ruser;

  lpc_home #(
    .NUM_HOSTS      (NUM_HOSTS),
    .NUM_MEDIA      (NUM_MEDIA),
    .TRACKER_ENTRIES(TRACKER_ENTRIES),
    .MEDIA_EXTENTS  (MEDIA_EXTENTS),
    .EXTENT_SHIFT   (EXTENT_SHIFT),
    .MEDIA_ID_WIDTH (MEDIA_ID_WIDTH),
    .READ_BUF_SLOTS (READ_BUF_SLOTS),
    .FEATURE_DC     (FEATURE_DC),
    .SF_ENTRIES     (SF_ENTRIES),
    .FEATURE_SF     (FEATURE_SF)
  ) u_home (
    .clk                  (clk),
    .rst_n                (rst_n),
    .top_home_index       (MediaW'(0)),
    .xbar_home_req_valid  (xbar_home_req_valid),
    .xbar_home_req        (xbar_home_req),
    .home_xbar_req_pop    (home_xbar_req_pop),
    .xbar_home_birsp_valid(xbar_home_birsp_valid),
    .xbar_home_birsp      (xbar_home_birsp),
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
    .regs_home_level      ('1),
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
    .media_rlast          (media_rlast),
    .media_ruser          (media_ruser)
  );

  // Outputs that this testbench does not check, among them the advisory load
  // levels, the home of a BIREQ and the sanitize and RAS ports
  logic unused_outputs;
  assign unused_outputs = ^{home_xbar_ndr.load, home_xbar_drs.load, home_xbar_bireq.home,
                            home_cap_drain_valid, home_cap_drain_extent,
                            home_san_done.line, home_san_done.error, home_ras_drop,
                            home_ras_err_valid[1], home_ras_err[1], home_regs_corrected};

  // Transactions of the reference model
  typedef struct {
    int               host;
    int               tag;
    opcode_e          opcode;
    int               line;
    logic [DataW-1:0] data;
    logic [MaskW-1:0] mask;
    logic [DataW-1:0] expected;
    bit               denied;
    bit               popped;
    bit               done;
    longint           head_at;
    meta_e            meta;
    bit               poison;
  } txn_t;

  txn_t                    txns            [      MaxTxns];
  int                      txn_count;
  int                      tag_txn         [int];
  int                      host_queue      [    NUM_HOSTS] [$];
  int                      host_outstanding[    NUM_HOSTS];
  int                      host_next_tag   [    NUM_HOSTS];
  logic    [    DataW-1:0] model_mem       [int];
  logic    [NUM_HOSTS-1:0] model_mask      [MEDIA_EXTENTS];
  cfg_op_t                 cfg_queue       [            $];
  bit                      shared_ext      [MEDIA_EXTENTS];

  // Back-invalidate responder
  // The hosts cache nothing, so every answer is clean.
  typedef struct {
    bi_id_t           id;
    longint           due;
    bit               dirty;
    bit               poison;
    logic [DataW-1:0] data;
    int               line;
    bit               stray;
  } bi_answer_t;

  // Modified lines and data
  logic [DataW-1:0]        host_dirty       [NUM_HOSTS] [int];
  bit                      host_dirty_poison[NUM_HOSTS] [int];

  bi_answer_t              bi_answers      [    NUM_HOSTS] [$];
  int                      bireqs;
  int                      birsps;
  bit                      bi_hold;
  bit                      reads_nc;
  int                      evictions;
  int                      waits;
  bit                      clean_poison;
  bi_id_t                  last_bi_id;
  int                      last_bi_host;
  int                      aw_count;

  // Records the pipeline must log for BI answers, and how many it did
  err_rec_t                bi_records      [$];
  int                      bi_records_seen;
  int                      errors;
  int                      completed;

  // AXI memory model
  typedef struct {
    int     id;
    int     line;
    longint due;
    bit     error;
  } axi_op_t;

  logic    [DataW-1:0] media_mem         [int];
  axi_op_t             read_ops          [$];
  axi_op_t             write_ops         [$];
  int                  aw_lines          [$];
  int                  aw_ids            [$];
  logic    [DataW-1:0] w_data            [$];
  logic    [MaskW-1:0] w_mask            [$];
  bit                  w_poison          [$];
  bit                  media_poison      [int];
  bit                  media_write_error [int];
  int                  media_latency_min;
  int                  media_latency_max;
  bit                  backpressure;
  bit                  r_hold;
  int                  reads_out_max;
  bit                  always_ready;
  int                  pops;
  int                  forwards;
  longint              last_ar_at;
  int                  last_ar_line;
  longint              last_r_at;
  longint              last_drs_at;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic logic [DataW-1:0] random_line();
    logic [DataW-1:0] value;
    for (int w = 0; w < DataW / 32; w++) begin
      value[w*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [DataW-1:0] merge(logic [DataW-1:0] old_data, logic [DataW-1:0] new_data,
                                             logic [MaskW-1:0] mask);
    logic [DataW-1:0] value;
    for (int b = 0; b < MaskW; b++) begin
      value[b*8+:8] = mask[b] ? new_data[b*8+:8] : old_data[b*8+:8];
    end
    return value;
  endfunction

  function automatic logic [DataW-1:0] mem_read(ref logic [DataW-1:0] mem[int], input int line);
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  function automatic int new_req(int host, opcode_e opcode, int line);
    int id;
    id                                 = txn_count++;
    txns[id].host                      = host;
    txns[id].tag                       = host_next_tag[host];
    txns[id].opcode                    = opcode;
    txns[id].line                      = line;
    txns[id].data                      = random_line();
    txns[id].mask                      = (opcode == OP_WRP) ? {$urandom, $urandom} : '1;
    txns[id].expected                  = '0;
    txns[id].denied                    = 1'b0;
    txns[id].popped                    = 1'b0;
    txns[id].done                      = 1'b0;
    txns[id].head_at                   = -1;
    txns[id].meta                      = META_NC;
    txns[id].poison                    = 1'b0;
    if (FEATURE_SF && opcode == OP_RD && !reads_nc) begin
      int pick;
      pick = $urandom_range(0, 2);
      txns[id].meta = (pick == 0) ? META_NC : (pick == 1) ? META_S : META_E;
    end
    host_next_tag[host]                = (host_next_tag[host] + 1) % NumTags;
    tag_txn[host*NumTags+txns[id].tag] = id;
    host_outstanding[host]++;
    host_queue[host].push_back(id);
    return id;
  endfunction

  function automatic int txn_of(int host, int tag);
    return tag_txn.exists(host * NumTags + tag) ? tag_txn[host*NumTags+tag] : -1;
  endfunction

  function automatic void finish_txn(int id, string what);
    if (txns[id].done) begin
      fail($sformatf("second %s for host %0d tag %0h", what, txns[id].host, txns[id].tag));
    end
    txns[id].done = 1'b1;
    completed++;
    host_outstanding[txns[id].host]--;
  endfunction

  // Pick a due op
  function automatic int pick_due(ref axi_op_t ops[$]);
    for (int i = 0; i < ops.size(); i++) begin
      bit older;
      older = 1'b0;
      for (int j = 0; j < i; j++) begin
        older |= (ops[j].id == ops[i].id);
      end
      if (!older && ops[i].due <= cycle) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Testbench engine
  always @(posedge clk) begin
    if (rst_n) begin
      // Admit in pop order
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (home_xbar_req_pop[h]) begin
          int id;
          pops++;
          id              = host_queue[h].pop_front();
          txns[id].popped = 1'b1;
          txns[id].denied = FEATURE_DC && !model_mask[txns[id].line/ExtentLines][h];
          if (!txns[id].denied) begin
            if (txns[id].opcode == OP_RD) begin
              txns[id].expected = mem_read(model_mem, txns[id].line);
            end else begin
              model_mem[txns[id].line] =
                merge(mem_read(model_mem, txns[id].line), txns[id].data, txns[id].mask);
            end
          end
        end
      end
      if (home_cap_cfg_ready) begin
        cfg_op_t op;
        op = cfg_queue.pop_front();
        if (op.kind == CFG_ALLOCATE) begin
          model_mask[int'(op.extent)] = op.hosts[NUM_HOSTS-1:0];
        end else if (op.kind == CFG_RELEASE) begin
          model_mask[int'(op.extent)] = '0;
        end
      end

      if (u_home.trk_fwd_valid) begin
        forwards++;
      end

      // Match BI records
      if (home_ras_err_valid[0] &&
          home_ras_err[0].kind inside {ERR_BI_POISON, ERR_BI_UNEXPECTED}) begin
        int found;
        found = -1;
        foreach (bi_records[i]) begin
          if (found < 0 && bi_records[i] == home_ras_err[0]) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf("record %s host %0d tag %0h port %0d address %0h that no BI answer calls for",
                         home_ras_err[0].kind.name(), home_ras_err[0].host, home_ras_err[0].tag,
                         home_ras_err[0].port, home_ras_err[0].addr));
        end else begin
          bi_records.delete(found);
          bi_records_seen++;
        end
      end
      if (FEATURE_SF && u_home.u_pipe_sf.pipe_bi_evict_valid_p3) begin
        evictions++;
      end
      if (FEATURE_SF && u_home.u_pipe_sf.pipe_bi_wait_valid_p3) begin
        waits++;
      end

      // Media AR, AW and W
      if (media_arvalid && media_arready) begin
        axi_op_t op;
        op.id   = int'(media_arid);
        op.line = int'(media_araddr) >> LineOffsetW;
        op.due  = cycle + longint'($urandom_range(media_latency_min, media_latency_max));
        read_ops.push_back(op);
        if (read_ops.size() > reads_out_max) begin
          reads_out_max = read_ops.size();
        end
        last_ar_at   = cycle;
        last_ar_line = op.line;
        if (media_arlen != 8'd0 || media_arsize != 3'd6 || media_arburst != 2'd1) begin
          fail("AR is not a single 64-byte INCR beat");
        end
      end
      if (media_awvalid && media_awready) begin
        aw_count++;
        if (media_awlen != 8'd0 || media_awsize != 3'd6 || media_awburst != 2'd1) begin
          fail("AW is not a single 64-byte INCR beat");
        end
        aw_lines.push_back(int'(media_awaddr) >> LineOffsetW);
        aw_ids.push_back(int'(media_awid));
      end
      if (media_wvalid && media_wready) begin
        w_data.push_back(media_wdata);
        w_mask.push_back(media_wstrb);
        w_poison.push_back(media_wuser);
        if (!media_wlast) begin
          fail("W beat without WLAST");
        end
      end
      while (aw_lines.size() != 0 && w_data.size() != 0) begin
        axi_op_t op;
        int      line;
        line            = aw_lines.pop_front();
        // WUSER sets line poison
        if (w_mask[0] == '1) begin
          media_poison[line] = w_poison[0];
        end
        void'(w_poison.pop_front());
        op.error = media_write_error.exists(line);
        if (op.error) begin
          void'(w_data.pop_front());
          void'(w_mask.pop_front());
        end else begin
          media_mem[line] = merge(mem_read(media_mem, line), w_data.pop_front(), w_mask.pop_front());
        end
        op.id           = aw_ids.pop_front();
        op.line         = line;
        op.due          = cycle + longint'($urandom_range(media_latency_min, media_latency_max));
        write_ops.push_back(op);
      end

      // Responses to the crossbar
      if (home_xbar_drs_valid) begin
        int id;
        last_drs_at = cycle;
        if (!xbar_home_drs_ready[int'(home_xbar_drs.host)]) begin
          fail("DRS to a host without room");
        end
        id = txn_of(int'(home_xbar_drs.host), int'(home_xbar_drs.tag));
        if (id < 0 || !txns[id].popped || txns[id].opcode != OP_RD) begin
          fail($sformatf("unexpected DRS host %0d tag %0h", home_xbar_drs.host, home_xbar_drs.tag));
        end else begin
          if (txns[id].denied) begin
            if (!home_xbar_drs.poison || home_xbar_drs.data != '0) begin
              fail("denied read not answered with poisoned zero data");
            end
          end else if (home_xbar_drs.poison != txns[id].poison ||
                       home_xbar_drs.data !== txns[id].expected) begin
            fail($sformatf(
                 "read host %0d tag %0h line %0h returned poison %0b data %0h..., expected %0h...",
                 txns[id].host,
                 txns[id].tag,
                 txns[id].line,
                 home_xbar_drs.poison,
                 home_xbar_drs.data[31:0],
                 txns[id].expected[31:0]
                 ));
          end
          finish_txn(id, "DRS");
        end
      end
      if (home_xbar_ndr_valid) begin
        int id;
        if (!xbar_home_ndr_ready[int'(home_xbar_ndr.host)]) begin
          fail("NDR to a host without room");
        end
        id = txn_of(int'(home_xbar_ndr.host), int'(home_xbar_ndr.tag));
        if (id < 0 || !txns[id].popped || txns[id].opcode == OP_RD) begin
          fail($sformatf("unexpected NDR host %0d tag %0h", home_xbar_ndr.host, home_xbar_ndr.tag));
        end else begin
          if (home_xbar_ndr.poison != txns[id].denied) begin
            fail("NDR poison disagrees with the firewall");
          end
          finish_txn(id, "NDR");
        end
      end
    end

    // Answer BIREQs clean
    if (rst_n && home_xbar_bireq_valid) begin
      bi_answer_t answer;
      bireqs++;
      if (!xbar_home_bireq_ready[int'(home_xbar_bireq.host)]) begin
        fail("BIREQ to a host without room");
      end
      if (!shared_ext[int'(home_xbar_bireq.line) / ExtentLines]) begin
        fail($sformatf("BIREQ for line %0h of a private extent", home_xbar_bireq.line));
      end
      answer.id    = home_xbar_bireq.id;
      answer.line  = int'(home_xbar_bireq.line);
      answer.stray = 1'b0;
      answer.dirty = host_dirty[int'(home_xbar_bireq.host)].exists(int'(home_xbar_bireq.line));
      if (answer.dirty) begin
        answer.data   = host_dirty[int'(home_xbar_bireq.host)][int'(home_xbar_bireq.line)];
        answer.poison = host_dirty_poison[int'(home_xbar_bireq.host)][int'(home_xbar_bireq.line)];
        host_dirty[int'(home_xbar_bireq.host)].delete(int'(home_xbar_bireq.line));
      end else begin
        answer.data   = '0;
        answer.poison = clean_poison;
      end
      answer.due = cycle + longint'($urandom_range(1, bi_hold ? 200 : 20));
      last_bi_id   = home_xbar_bireq.id;
      last_bi_host = int'(home_xbar_bireq.host);
      bi_answers[int'(home_xbar_bireq.host)].push_back(answer);
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (rst_n && home_xbar_birsp_pop[h]) begin
        bi_answer_t answer;
        birsps++;
        answer = bi_answers[h].pop_front();
        // Stray and poisoned records
        if (answer.stray) begin
          bi_records.push_back('{source: SRC_HOME, kind: ERR_BI_UNEXPECTED, host: HostW'(h),
                                 tag: TagW'(answer.id), port: '0, addr: '0});
        end else if (answer.dirty && answer.poison) begin
          bi_records.push_back('{source: SRC_HOME, kind: ERR_BI_POISON, host: HostW'(h),
                                 tag: TagW'(answer.id), port: '0,
                                 addr: HpaW'(answer.line) << LineOffsetW});
        end
      end
      xbar_home_birsp_valid[h] <= rst_n && (bi_answers[h].size() != 0) &&
                                  (bi_answers[h][0].due <= cycle);
      if (bi_answers[h].size() != 0) begin
        xbar_home_birsp[h].host   <= HostW'(h);
        xbar_home_birsp[h].id     <= bi_answers[h][0].id;
        xbar_home_birsp[h].dirty  <= bi_answers[h][0].dirty;
        xbar_home_birsp[h].poison <= bi_answers[h][0].poison;
        xbar_home_birsp[h].data   <= bi_answers[h][0].data;
      end
      xbar_home_bireq_ready[h] <= always_ready || ($urandom_range(0, 3) != 0);
    end

    // Drive R and B
    if (!media_rvalid || media_rready) begin
      int i;
      media_rvalid <= 1'b0;
      i = r_hold ? -1 : pick_due(read_ops);
      if (rst_n && i >= 0) begin
        media_rvalid <= 1'b1;
        media_rid    <= MEDIA_ID_WIDTH'(read_ops[i].id);
        media_rdata  <= mem_read(media_mem, read_ops[i].line);
        media_rresp  <= 2'b00;
        media_rlast  <= 1'b1;
        media_ruser  <= {1'b0, media_poison.exists(read_ops[i].line) &&
                            media_poison[read_ops[i].line]};
        last_r_at    <= cycle + 1;
        read_ops.delete(i);
      end
    end
    if (!media_bvalid || media_bready) begin
      int i;
      media_bvalid <= 1'b0;
      i = pick_due(write_ops);
      if (rst_n && i >= 0) begin
        media_bvalid <= 1'b1;
        media_bid    <= MEDIA_ID_WIDTH'(write_ops[i].id);
        media_bresp  <= write_ops[i].error ? 2'b10 : 2'b00;
        write_ops.delete(i);
      end
    end

    // Random media stalls
    media_arready <= !backpressure || ($urandom_range(0, 3) != 0);
    media_awready <= !backpressure || ($urandom_range(0, 3) != 0);
    media_wready  <= !backpressure || ($urandom_range(0, 3) != 0);

    // Drive heads, ops and room
    for (int h = 0; h < NUM_HOSTS; h++) begin
      xbar_home_req_valid[h] <= (host_queue[h].size() != 0);
      if (host_queue[h].size() != 0) begin
        int       id;
        dec_req_t req;
        id         = host_queue[h][0];
        req        = '0;
        req.host   = HostW'(h);
        req.tag    = TagW'(txns[id].tag);
        req.opcode = txns[id].opcode;
        req.meta   = txns[id].meta;
        req.line   = LocalLineW'(txns[id].line);
        req.mask   = txns[id].mask;
        req.data   = txns[id].data;
        xbar_home_req[h] <= req;
        if (txns[id].head_at < 0) begin
          txns[id].head_at = cycle + 1;
        end
      end
      xbar_home_ndr_ready[h] <= !ndr_hold[h] && (always_ready || ($urandom_range(0, 7) != 0));
      xbar_home_drs_ready[h] <= !drs_hold[h] && (always_ready || ($urandom_range(0, 7) != 0));
    end
    cap_home_cfg_valid <= (cfg_queue.size() != 0);
    if (cfg_queue.size() != 0) begin
      cap_home_cfg <= cfg_queue[0];
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain(string phase);
    longint start;
    start = cycle;
    forever begin
      bit busy;
      @(negedge clk);
      busy = (cfg_queue.size() != 0);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        busy |= (host_outstanding[h] != 0);
      end
      if (!busy) begin
        break;
      end
      if (cycle - start > 20000) begin
        fail($sformatf("%s: ops outstanding after 20000 cycles", phase));
        $display("TEST FAILED");
        $fatal(1, "hang");
      end
    end
    $display("[%0d] %s: done, %0d ops finished, %0d forwarded, errors %0d", cycle, phase,
             completed, forwards, errors);
  endtask

  // Uncontended latency budgets
  task automatic test_latency();
    int id;
    $display("[%0d] directed: latency of an uncontended read", cycle);
    media_latency_min = 20;
    media_latency_max = 20;
    always_ready      = 1'b1;
    for (int i = 0; i < 4; i++) begin
      id = new_req(i % NUM_HOSTS, OP_RD, ExtentLines + 16 * i);
      drain("latency");
      if (last_ar_line != txns[id].line) begin
        fail("read never reached AR");
      end
      $display(
        "[%0d] latency: head at %0d, AR at %0d (%0d cycles), R at %0d, DRS at %0d (%0d cycles)",
        cycle, txns[id].head_at, last_ar_at, last_ar_at - txns[id].head_at, last_r_at, last_drs_at,
        last_drs_at - last_r_at);
      if (last_ar_at - txns[id].head_at >
          (FEATURE_SF ? longint'(SharedArBudget) : longint'(ArBudget))) begin
        fail($sformatf(
             "head to AR took %0d cycles, budget %0d", last_ar_at - txns[id].head_at,
             FEATURE_SF ? SharedArBudget : ArBudget));
      end
      if (last_drs_at - last_r_at > longint'(DrsBudget)) begin
        fail($sformatf("R to DRS took %0d cycles, budget %0d", last_drs_at - last_r_at, DrsBudget));
      end
    end
    // Compare with a private read
    if (FEATURE_SF) begin
      longint shared_cycles;
      shared_cycles = last_ar_at - txns[id].head_at;
      id = new_req(0, OP_RD, 2 * ExtentLines + 5);
      drain("latency");
      $display("[%0d] latency: shared read %0d cycles, private read %0d cycles, added %0d",
               cycle, shared_cycles, last_ar_at - txns[id].head_at,
               shared_cycles - (last_ar_at - txns[id].head_at));
      if (last_ar_at - txns[id].head_at > longint'(ArBudget)) begin
        fail("private read missed its budget");
      end
      if (shared_cycles - (last_ar_at - txns[id].head_at) > 2) begin
        fail("a conflict-free shared read added more than 2 cycles");
      end
    end
    media_latency_min = 2;
    media_latency_max = 40;
    always_ready      = 1'b0;
  endtask

  // One op per cycle
  task automatic test_throughput();
    int     start_pops;
    longint start;
    int     offered;
    real    rate;
    // Shared reads with meta NC need no way and no BI, so they test the set
    // reads and stalls of the pipeline alone
    $display("[%0d] directed: read throughput of one home", cycle);
    reads_nc          = 1'b1;
    media_latency_min = 40;
    media_latency_max = 40;
    always_ready      = 1'b1;
    offered           = 0;
    start_pops        = pops;
    start             = cycle;
    while (cycle - start < 2000) begin
      @(negedge clk);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (host_queue[h].size() < HostDepth && host_outstanding[h] < HostLimit) begin
          void'(new_req(h, OP_RD, ExtentLines + (offered % ExtentLines)));
          offered++;
        end
      end
    end
    rate = real'(pops - start_pops) / real'(cycle - start);
    drain("throughput");
    reads_nc = 1'b0;
    $display("[%0d] throughput: %0.3f ops per cycle over 2000 cycles", cycle, rate);
    // Only a home with room for 48 reads in flight can cover the 40-cycle media latency
    if (NUM_HOSTS > 1 && home_entries(
        TRACKER_ENTRIES, NUM_MEDIA
      ) >= 48 && READ_BUF_SLOTS >= 48 && rate < 0.9) begin
      fail($sformatf("home took %0.3f ops per cycle, expected one", rate));
    end
    media_latency_min = 2;
    media_latency_max = 40;
    always_ready      = 1'b0;
  endtask

  // Random traffic on few lines
  task automatic test_random(int ops);
    int issued;
    int reported;
    $display("[%0d] random: %0d ops from %0d hosts", cycle, ops, NUM_HOSTS);
    issued   = 0;
    reported = 0;
    while (issued < ops) begin
      @(negedge clk);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (host_queue[h].size() < HostDepth && host_outstanding[h] < HostLimit && $urandom_range(
            0, 3
          ) != 0) begin
          int      pick;
          int      line;
          opcode_e opcode;
          pick = $urandom_range(0, 99);
          opcode = (pick < 55) ? OP_RD : (pick < 85) ? OP_WR : OP_WRP;
          line = ($urandom_range(0, 9) == 0) ? 2 * ExtentLines + $urandom_range(0, 3) :
            ExtentLines + $urandom_range(0, 15);
          void'(new_req(h, opcode, line));
          issued++;
        end
      end
      if (issued / 1000 != reported) begin
        reported = issued / 1000;
        $display("[%0d] random: %0d ops offered, %0d finished", cycle, issued, completed);
      end
    end
    drain("random");
  endtask

  // Shared traffic on two snoop-filter sets
  // More lines than ways evict ways while BIs are out, and slow BI answers keep every
  // way busy at times.
  task automatic test_sf_random(int ops);
    int issued;
    int lines[$];
    $display("[%0d] snoop filter: %0d ops on two full sets", cycle, ops);
    for (int x = 1; x < int'(MEDIA_EXTENTS); x++) begin
      if (shared_ext[x]) begin
        lines.push_back(x * ExtentLines);
        lines.push_back(x * ExtentLines + 1);
      end
    end
    issued = 0;
    while (issued < ops) begin
      @(negedge clk);
      bi_hold = (issued / 500) % 2 == 1;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (host_queue[h].size() < HostDepth && host_outstanding[h] < HostLimit &&
            $urandom_range(0, 1) != 0) begin
          int      pick;
          opcode_e opcode;
          pick   = $urandom_range(0, 99);
          opcode = (pick < 70) ? OP_RD : (pick < 90) ? OP_WR : OP_WRP;
          void'(new_req(h, opcode, lines[$urandom_range(0, lines.size() - 1)]));
          issued++;
        end
      end
    end
    bi_hold = 1'b0;
    drain("snoop filter");
    $display("[%0d] snoop filter: %0d BIREQs, %0d BIRSPs, %0d evictions, %0d waits for a slot or entry",
             cycle, bireqs, birsps, evictions, waits);
    if (bireqs == 0 || bireqs != birsps) begin
      fail($sformatf("%0d BIREQs and %0d BIRSPs", bireqs, birsps));
    end
    if (evictions == 0) begin
      fail("no snoop-filter eviction happened");
    end
  endtask

  // Read and wait
  task automatic read_meta(int host, int line, meta_e meta, bit poison, string phase);
    int id;
    id                = new_req(host, OP_RD, line);
    txns[id].meta     = meta;
    txns[id].poison   = poison;
    drain(phase);
  endtask

  // Make a line modified
  function automatic void host_store(int host, int line, bit poison);
    logic [DataW-1:0] data;
    data                          = random_line();
    host_dirty[host][line]        = data;
    host_dirty_poison[host][line] = poison;
    model_mem[line]               = data;
  endfunction

  // Dirty and poisoned answers
  task automatic test_sf_dirty();
    int set_lines[$];
    int x;
    int y;
    $display("[%0d] snoop filter: dirty and poisoned BI answers", cycle);
    x = 3 * ExtentLines + 7;
    read_meta(0, x, META_E, 1'b0, "dirty: host 0 takes a line exclusive");
    host_store(0, x, 1'b0);
    read_meta(1, x, META_S, 1'b0, "dirty: host 1 reads the modified line");
    if (mem_read(media_mem, x) !== model_mem[x]) begin
      fail("dirty data of a BI answer did not reach media");
    end
    y = 4 * ExtentLines + 9;
    read_meta(2, y, META_E, 1'b0, "dirty: host 2 takes a line exclusive");
    host_store(2, y, 1'b1);
    read_meta(0, y, META_NC, 1'b1, "dirty: host 0 reads poisoned dirty data");

    // Partial write over modified
    y = 5 * ExtentLines + 11;
    read_meta(0, y, META_E, 1'b0, "dirty: host 0 takes a line exclusive");
    host_store(0, y, 1'b0);
    void'(new_req(1, OP_WRP, y));
    drain("dirty: host 1 writes part of the modified line");
    read_meta(2, y, META_NC, 1'b0, "dirty: host 2 reads the merged line");
    if (mem_read(media_mem, y) !== model_mem[y]) begin
      fail("partial write did not merge under the dirty data");
    end

    // Fill one set with lines host 0 holds modified, every other one
    // poisoned, then evict one of them
    for (int k = 0; k < int'(SfWays); k++) begin
      set_lines.push_back((3 + k) * ExtentLines + 200);
    end
    foreach (set_lines[k]) begin
      int id;
      id            = new_req(0, OP_RD, set_lines[k]);
      txns[id].meta = META_E;
    end
    drain("dirty: host 0 fills a set");
    foreach (set_lines[k]) begin
      host_store(0, set_lines[k], k % 2 == 1);
    end
    read_meta(1, (3 + SfWays) * ExtentLines + 200, META_E, 1'b0, "dirty: host 1 evicts a way");
    foreach (set_lines[k]) begin
      read_meta(2, set_lines[k], META_NC, k % 2 == 1, "dirty: host 2 reads the set back");
      if (mem_read(media_mem, set_lines[k]) !== model_mem[set_lines[k]]) begin
        fail($sformatf("line %0h lost its dirty data", set_lines[k]));
      end
    end
  endtask

  // Poisoned and stray answers
  task automatic test_sf_records();
    bi_answer_t answer;
    int         z;
    int         aws;
    $display("[%0d] snoop filter: records of BI answers", cycle);

    // Clean poisoned answer
    z = 6 * ExtentLines + 13;
    read_meta(0, z, META_E, 1'b0, "records: host 0 takes a line exclusive");
    clean_poison = 1'b1;
    read_meta(1, z, META_E, 1'b0, "records: host 0 answers clean with poison");
    clean_poison = 1'b0;

    // Poisoned dirty answer dropped
    host_store(1, z, 1'b1);
    void'(new_req(2, OP_WR, z));
    drain("records: host 2 writes over a poisoned modified line");
    read_meta(0, z, META_NC, 1'b0, "records: host 0 reads the written line");

    // Stray answers, each logged once
    aws          = aw_count;
    answer.due   = cycle;
    answer.data  = random_line();
    answer.line  = 0;
    answer.stray = 1'b1;
    for (int k = 0; k < 4; k++) begin
      int slot;
      slot          = (k == 0) ? 3 : (k == 1) ? int'(BiReqSlots) + 1 : (k == 2) ? 14 : -1;
      answer.id     = (slot < 0) ? last_bi_id : bi_id_t'(slot);
      answer.dirty  = (k != 2);
      answer.poison = (k != 2);
      bi_answers[(slot < 0) ? last_bi_host : k % NUM_HOSTS].push_back(answer);
      idle(20);
    end
    idle(40);
    if (aw_count != aws) begin
      fail($sformatf("stray BI answers caused %0d media writes", aw_count - aws));
    end
    read_meta(1, z, META_NC, 1'b0, "records: host 1 reads the line after the stray answers");

    if (bi_records.size() != 0) begin
      fail($sformatf("%0d expected BI records were not logged, the first %s host %0d tag %0h",
                     bi_records.size(), bi_records[0].kind.name(), bi_records[0].host,
                     bi_records[0].tag));
    end
    $display("[%0d] records: %0d BI records logged as expected", cycle, bi_records_seen);
    if (bi_records_seen < 4 + SfWays / 2) begin
      fail($sformatf("only %0d BI records were checked", bi_records_seen));
    end
  endtask

  // Forward copy holds R
  bit rready_low_q;
  int rready_holds;
  always @(posedge clk) begin
    if (rst_n && cycle > 10) begin
      if (!media_rready && rready_low_q) begin
        fail($sformatf("media_rready low for more than one cycle at cycle %0d", cycle));
      end
      if (!media_rready && !rready_low_q) begin
        rready_holds++;
      end
      rready_low_q <= !media_rready;
    end else begin
      rready_low_q <= 1'b0;
    end
  end

  // Count background ops
  int bg_taken;
  int bg_zero_done;
  int bg_scrub_done;
  always @(posedge clk) begin
    if (rst_n) begin
      if (san_home_bg_valid && home_san_bg_ready) begin
        bg_taken++;
      end
      if (home_san_done_valid) begin
        if (home_san_done.kind == BG_ZERO_WRITE) begin
          bg_zero_done++;
        end else begin
          bg_scrub_done++;
        end
      end
    end
  end

  // Offer a background op
  task automatic offer_bg(bg_kind_e kind, int line, int limit, output int waited);
    int taken;
    taken = bg_taken;
    san_home_bg_valid = 1'b1;
    san_home_bg       = '{kind: kind, line: LocalLineW'(line)};
    waited            = 0;
    while (bg_taken == taken && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    san_home_bg_valid = 1'b0;
  endtask

  // Background ops beside held credits
  task automatic test_bg_hold();
    localparam int Zeros = 6;
    localparam int TakeLimit = 400;
    int held;
    int waited;
    int longest;
    int zero_done;
    int scrub_done;
    int reads;
    $display("[%0d] background hold: every host holds its NDR credits", cycle);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ndr_hold[h] = 1'b1;
    end
    for (int k = 0; k < 2 * int'(ReqEntries); k++) begin
      void'(new_req(k % NUM_HOSTS, OP_WR, ExtentLines + k));
    end
    idle(800);
    held = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      held += int'(u_home.u_quota.u_reserve.use_q[h]);
    end
    $display("[%0d] background hold: the hosts hold %0d of %0d request entries", cycle, held,
             ReqEntries);
    if (held != int'(ReqEntries)) begin
      fail($sformatf("the hosts hold %0d request entries, expected all %0d", held, ReqEntries));
    end

    // Zero writes in turn
    longest   = 0;
    zero_done = bg_zero_done;
    for (int k = 0; k < Zeros; k++) begin
      offer_bg(BG_ZERO_WRITE, k, TakeLimit, waited);
      longest = (waited > longest) ? waited : longest;
      if (waited >= TakeLimit) begin
        fail($sformatf("zero write %0d not taken in %0d cycles", k, TakeLimit));
        break;
      end
    end
    idle(200);
    $display("[%0d] background hold: %0d of %0d zero writes done, longest wait %0d cycles",
             cycle, bg_zero_done - zero_done, Zeros, longest);
    if (bg_zero_done - zero_done != Zeros) begin
      fail($sformatf("%0d of %0d zero writes done while the hosts hold their NDR credits",
                     bg_zero_done - zero_done, Zeros));
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ndr_hold[h] = 1'b0;
    end
    drain("background hold: the hosts return their NDR credits");

    // Fill every read-buffer slot with reads whose DRS cannot leave
    $display("[%0d] background hold: every host holds its DRS credits", cycle);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      drs_hold[h] = 1'b1;
    end
    reads = int'(READ_BUF_SLOTS) + 2 * int'(NUM_HOSTS);
    for (int k = 0; k < reads; k++) begin
      void'(new_req(k % NUM_HOSTS, OP_RD, ExtentLines + k));
    end
    idle(800);
    $display("[%0d] background hold: %0d read-buffer slots free", cycle,
             $countones(u_home.u_media.u_data_buf.slot_free_q));
    if (u_home.u_media.u_data_buf.slot_free_q != '0) begin
      fail("read-buffer slots left free while every host holds its DRS credits");
    end

    // Background with full slots
    scrub_done = bg_scrub_done;
    zero_done  = bg_zero_done;
    for (int k = 0; k < 2; k++) begin
      offer_bg(BG_SCRUB_READ, 40 + k, TakeLimit, waited);
      if (waited >= TakeLimit) begin
        fail($sformatf("scrub read %0d not taken in %0d cycles with every read-buffer slot held",
                       k, TakeLimit));
      end
      offer_bg(BG_ZERO_WRITE, k, TakeLimit, waited);
      if (waited >= TakeLimit) begin
        fail("zero write not taken while the read buffer is full");
      end
    end
    idle(200);
    $display("[%0d] background hold: %0d scrub reads and %0d zero writes done with the read buffer full",
             cycle, bg_scrub_done - scrub_done, bg_zero_done - zero_done);
    if (bg_scrub_done - scrub_done != 2) begin
      fail("scrub reads did not complete while the read buffer was full");
    end
    if (bg_zero_done - zero_done != 2) begin
      fail("zero writes did not complete while the read buffer was full");
    end

    // Return the credits and drain
    for (int h = 0; h < NUM_HOSTS; h++) begin
      drs_hold[h] = 1'b0;
    end
    drain("background hold: the hosts return their DRS credits");
  endtask

  // DRS held, reads of writes
  task automatic test_drs_hold();
    int x;
    int y;
    int read_id;
    int write_id;
    $display("[%0d] DRS hold: host 0 holds its DRS credits and reads behind host 1's writes",
             cycle);
    rbuf_quota[0]    = 4;
    tracker_quota[1] = 8;
    drs_hold[0]      = 1'b1;
    idle(4);

    // Fill host 0's quota
    for (int k = 0; k < 6; k++) begin
      void'(new_req(0, OP_RD, ExtentLines + 300 + k));
    end
    idle(300);
    x = ExtentLines + 100;
    y = ExtentLines + 200;

    // Write past host 1's quota
    void'(new_req(1, OP_WR, x));
    idle(12);
    void'(new_req(0, OP_RD, x));
    idle(12);
    for (int k = 0; k < 8; k++) begin
      write_id = new_req(1, OP_WR, x);
    end
    read_id = new_req(1, OP_RD, y);
    idle(3000);
    $display("[%0d] DRS hold: host 1 last write done %0b, host 1 read done %0b, forwards %0d",
             cycle, txns[write_id].done, txns[read_id].done, forwards);
    if (!txns[write_id].done || !txns[read_id].done) begin
      fail("host 1 was stopped by the reads of host 0, which holds its DRS credits");
    end
    if (u_home.u_rbuf_quota.u_reserve.use_q[0] > 4) begin
      fail($sformatf("host 0 holds %0d slots above its quota of 4",
                     u_home.u_rbuf_quota.u_reserve.use_q[0]));
    end

    // Return credits and finish
    drs_hold[0] = 1'b0;
    drain("DRS hold: host 0 returns its credits");
    rbuf_quota[0]    = '1;
    tracker_quota[1] = '1;
  endtask

  // Ops of one case
  typedef struct {
    int      host;
    opcode_e opcode;
    int      line;
  } offer_t;

  // Queue reads and writes for one host on lines of extent 1 that no other op
  // of the case uses. Reads take the first 160 lines and writes the rest.
  function automatic void offer_host(ref offer_t offers[$], input int host, input int reads,
                                     input int writes, input int base, input bit writes_first,
                                     input bit shuffle);
    offer_t list[$];
    for (int k = 0; k < writes; k++) begin
      list.push_back('{host: host, opcode: OP_WR,
                       line: ExtentLines + 160 + (base + host * 24 + k) % 96});
    end
    for (int k = 0; k < reads; k++) begin
      offer_t read;
      read = '{host: host, opcode: OP_RD, line: ExtentLines + (base + host * 40 + k) % 160};
      if (writes_first) begin
        list.push_back(read);
      end else begin
        list.push_front(read);
      end
    end
    if (shuffle) begin
      for (int k = list.size() - 1; k > 0; k--) begin
        int     pick;
        offer_t swap;
        pick       = $urandom_range(0, k);
        swap       = list[k];
        list[k]    = list[pick];
        list[pick] = swap;
      end
    end
    foreach (list[k]) begin
      offers.push_back(list[k]);
    end
  endfunction

  // Merge per-host lists
  function automatic void arrange(ref offer_t offers[$], input int order);
    offer_t sorted[$];
    if (order == 1) begin
      for (int h = NUM_HOSTS - 1; h >= 0; h--) begin
        foreach (offers[k]) begin
          if (offers[k].host == h) begin
            sorted.push_back(offers[k]);
          end
        end
      end
      offers = sorted;
    end else if (order >= 2) begin
      int next[NUM_HOSTS];
      int left[NUM_HOSTS];
      int total;
      total = offers.size();
      for (int h = 0; h < NUM_HOSTS; h++) begin
        left[h] = 0;
        next[h] = 0;
      end
      foreach (offers[k]) begin
        left[offers[k].host]++;
      end
      // Weighted next host
      while (sorted.size() < total) begin
        int pick;
        int host;
        pick = $urandom_range(0, total - sorted.size() - 1);
        host = 0;
        while (pick >= left[host]) begin
          pick -= left[host];
          host++;
        end
        while (offers[next[host]].host != host) begin
          next[host]++;
        end
        sorted.push_back(offers[next[host]]);
        next[host]++;
        left[host]--;
      end
      offers = sorted;
    end
  endfunction

  // Offer the ops with media holding every R, then count the reads outstanding
  // once the count has not moved for a while
  task automatic flight_case(string name, ref offer_t offers[$], input int gap,
                             input int expected);
    int outstanding;
    int quiet;
    idle(4);
    r_hold        = 1'b1;
    reads_out_max = 0;
    foreach (offers[k]) begin
      void'(new_req(offers[k].host, offers[k].opcode, offers[k].line));
      if (gap > 0) begin
        idle($urandom_range(0, gap));
      end
    end
    outstanding = -1;
    quiet       = 0;
    while (quiet < int'(FlightQuiet)) begin
      @(negedge clk);
      if (read_ops.size() != outstanding) begin
        outstanding = read_ops.size();
        quiet       = 0;
      end else begin
        quiet++;
      end
    end
    $display("[%0d] reads in flight: %s, %0d ops offered, %0d reads outstanding, at most %0d, expected %0d",
             cycle, name, offers.size(), outstanding, reads_out_max, expected);
    if (outstanding != expected || reads_out_max != expected) begin
      fail($sformatf("%s: %0d reads outstanding, at most %0d, expected exactly %0d", name,
                     outstanding, reads_out_max, expected));
    end
    r_hold = 1'b0;
    drain(name);
  endtask

  // Fill one media port with reads while media holds every R, for several
  // arrival orders and quota settings
  task automatic test_reads_in_flight();
    int tracker_reset;
    int rbuf_reset;
    int per_host;
    int at_reset;
    $display("[%0d] directed: %0d reads in flight at one port while media holds R", cycle,
             FlightTarget);
    tracker_reset     = int'(ReqEntries) / int'(NUM_HOSTS) + int'(TrackerReserveReset);
    rbuf_reset        = int'(READ_BUF_SLOTS) / int'(NUM_HOSTS) + int'(RbufReserveReset);
    per_host          = (int'(FlightTarget) + 8 + int'(NUM_HOSTS) - 1) / int'(NUM_HOSTS);
    per_host          = (per_host > tracker_reset) ? tracker_reset : per_host;
    per_host          = (per_host > rbuf_reset) ? rbuf_reset : per_host;

    // The reset quotas of all hosts can add up to less than the port holds
    at_reset          = int'(NUM_HOSTS) * per_host;
    at_reset          = (at_reset > int'(FlightTarget)) ? int'(FlightTarget) : at_reset;
    reads_nc          = 1'b1;
    media_latency_min = 20;
    media_latency_max = 20;
    always_ready      = 1'b1;

    for (int round = 0; round < int'(FlightRounds); round++) begin
      offer_t offers[$];
      int     base;
      int     gap;
      bit     shuffle;
      string  order;
      void'($urandom(32'h5eed_0000 + 32'(round)));
      base    = $urandom_range(0, 159);
      gap     = (round < 2) ? 0 : round - 1;
      shuffle = (round != 0);
      order   = (round == 0) ? "host by host" : (round == 1) ? "host by host, reversed" : "mixed";
      $display("[%0d] reads in flight: round %0d, order %s, gaps up to %0d cycles", cycle, round,
               order, gap);

      // One host whose quotas and reserves allow every slot, the other
      // hosts' reserves lowered to 0 first
      for (int h = 0; h < NUM_HOSTS; h++) begin
        tracker_quota[h]   = QuotaW'(ReqEntries);
        rbuf_quota[h]      = RbufQuotaW'(READ_BUF_SLOTS);
        tracker_reserve[h] = '0;
        rbuf_reserve[h]    = '0;
      end
      offers.delete();
      offer_host(offers, 0, int'(FlightTarget) + 8, 0, base, 1'b1, shuffle);
      flight_case("one host", offers, gap, int'(FlightTarget));

      // Reset quotas and reserves
      for (int h = 0; h < NUM_HOSTS; h++) begin
        tracker_quota[h]   = QuotaW'(tracker_reset);
        rbuf_quota[h]      = RbufQuotaW'(rbuf_reset);
        tracker_reserve[h] = QuotaW'(TrackerReserveReset);
        rbuf_reserve[h]    = RbufQuotaW'(RbufReserveReset);
      end
      offers.delete();
      for (int h = 0; h < NUM_HOSTS; h++) begin
        offer_host(offers, h, per_host, 0, base, 1'b1, shuffle);
      end
      arrange(offers, round);
      flight_case("hosts at the reset quotas", offers, gap, at_reset);

      // Writes among the reads
      offers.delete();
      for (int h = 0; h < NUM_HOSTS; h++) begin
        offer_host(offers, h, per_host, 4, base, round == 0, shuffle);
      end
      arrange(offers, round);
      flight_case("hosts at the reset quotas with writes", offers, gap, at_reset);

      // Quotas filling the port
      if (NUM_HOSTS > 1) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          tracker_quota[h]   = QuotaW'((h < 2) ? FlightTarget / 2 : 1);
          rbuf_quota[h]      = RbufQuotaW'((h < 2) ? FlightTarget / 2 : 1);
          tracker_reserve[h] = '0;
          rbuf_reserve[h]    = '0;
        end
        offers.delete();
        for (int h = 0; h < 2; h++) begin
          offer_host(offers, h, int'(FlightTarget) / 2 + 4, 0, base, 1'b1, shuffle);
        end
        arrange(offers, round);
        flight_case("two hosts at quotas that add up to the slots", offers, gap,
                    int'(FlightTarget));
      end

      // A second read of one line waits for the first one's data, so one
      // entry holds a read without an AR
      for (int h = 0; h < NUM_HOSTS; h++) begin
        tracker_quota[h]   = QuotaW'(ReqEntries);
        rbuf_quota[h]      = RbufQuotaW'(READ_BUF_SLOTS);
        tracker_reserve[h] = '0;
        rbuf_reserve[h]    = '0;
      end
      offers.delete();
      offer_host(offers, 0, int'(FlightTarget) + 8, 0, base, 1'b1, 1'b0);
      offers[2].line = offers[0].line;
      flight_case("one host reading one line twice", offers, gap, int'(FlightTarget) - 1);
    end

    for (int h = 0; h < NUM_HOSTS; h++) begin
      tracker_quota[h]   = '1;
      rbuf_quota[h]      = '1;
      tracker_reserve[h] = QuotaW'(TrackerReserveReset);
      rbuf_reserve[h]    = RbufQuotaW'(RbufReserveReset);
    end
    reads_nc          = 1'b0;
    media_latency_min = 2;
    media_latency_max = 40;
    always_ready      = 1'b0;
  endtask

  // Refused dirty write
  task automatic test_sf_dirty_write_error();
    int               x;
    int               id;
    logic [DataW-1:0] old_data;
    $display("[%0d] snoop filter: dirty BI data whose media write fails", cycle);
    x = 6 * ExtentLines + 13;
    read_meta(0, x, META_E, 1'b0, "dirty write error: host 0 takes a line exclusive");
    host_store(0, x, 1'b0);
    old_data             = mem_read(media_mem, x);
    media_write_error[x] = 1'b1;

    // Zero poisoned data expected
    id              = new_req(1, OP_RD, x);
    txns[id].meta   = META_S;
    txns[id].poison = 1'b1;
    wait (txns[id].popped);
    txns[id].expected = '0;
    drain("dirty write error: host 1 reads the modified line");
    media_write_error.delete(x);
    if (mem_read(media_mem, x) !== old_data) begin
      fail("media changed under a refused write");
    end
    model_mem[x] = old_data;
    read_meta(2, x, META_NC, 1'b0, "dirty write error: host 2 reads the line from media");
  endtask

  initial begin
    cycle                 = 0;
    errors                = 0;
    completed             = 0;
    txn_count             = 0;
    media_latency_min     = 2;
    media_latency_max     = 40;
    backpressure          = 1'b0;
    r_hold                = 1'b0;
    reads_out_max         = 0;
    always_ready          = 1'b0;
    pops                  = 0;
    forwards              = 0;
    last_ar_at            = 0;
    last_ar_line          = -1;
    last_r_at             = 0;
    last_drs_at           = 0;
    media_awready         = 1'b1;
    media_wready          = 1'b1;
    media_arready         = 1'b1;
    media_rvalid          = 1'b0;
    media_bvalid          = 1'b0;
    bireqs                = 0;
    birsps                = 0;
    bi_hold               = 1'b0;
    reads_nc              = 1'b0;
    evictions             = 0;
    waits                 = 0;
    clean_poison          = 1'b0;
    last_bi_id            = '0;
    last_bi_host          = 0;
    aw_count              = 0;
    bi_records_seen       = 0;
    san_home_bg_valid     = 1'b0;
    san_home_bg           = '0;
    regs_home_weight      = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_outstanding[h] = 0;
      host_next_tag[h]    = 0;
    end
    for (int x = 0; x < int'(MEDIA_EXTENTS); x++) begin
      model_mask[x] = '0;
    end
    $display("tb_home: %0d hosts, %0d tracker entries, firewall %0b", NUM_HOSTS, home_entries(
             TRACKER_ENTRIES, NUM_MEDIA), FEATURE_DC);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    // Give extent 1 to every host and extent 2 to host 0. With the snoop
    // filter, extent 1 and extents 3 and up are shared.
    for (int x = 0; x < int'(MEDIA_EXTENTS); x++) begin
      shared_ext[x] = FEATURE_SF && (x == 1 || x >= 3);
    end
    cfg_queue.push_back('{kind: CFG_ALLOCATE, extent: ExtentIndexW'(1), hosts: '1,
                          shared: shared_ext[1]});
    cfg_queue.push_back('{kind: CFG_ALLOCATE, extent: ExtentIndexW'(2), hosts: MaxHosts'(1),
                        shared: 1'b0});
    if (FEATURE_SF) begin
      for (int x = 3; x < int'(MEDIA_EXTENTS); x++) begin
        cfg_queue.push_back('{kind: CFG_ALLOCATE, extent: ExtentIndexW'(x), hosts: '1,
                              shared: 1'b1});
      end
    end
    idle(20 + (FEATURE_SF ? int'(SfSets) : 0));

    test_latency();
    test_throughput();
    test_random(RANDOM_OPS / 2);
    $display("[%0d] random: media backpressure on", cycle);
    backpressure = 1'b1;
    test_random(RANDOM_OPS / 2);
    backpressure = 1'b0;
    test_drs_hold();
    test_reads_in_flight();
    test_bg_hold();
    if (FEATURE_SF) begin
      backpressure = 1'b0;
      test_sf_random(RANDOM_OPS);
      test_sf_dirty();
      test_sf_records();
      test_sf_dirty_write_error();
    end

    if (forwards == 0) begin
      fail("no read was forwarded from a write");
    end
    $display("[%0d] %0d forwards, %0d single-cycle R holds", cycle, forwards, rready_holds);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
