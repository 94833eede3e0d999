// Address decode unit testbench

module tb_addr_decode;
  import lpc_pkg::*;

  parameter int unsigned NUM_MEDIA     = 8;
  parameter int unsigned NUM_DECODERS  = 8;
  parameter int unsigned MEDIA_EXTENTS = 256;
  parameter int unsigned EXTENT_SHIFT  = 28;

  localparam int unsigned HostId = 2;
  localparam longint unsigned ExtentBytes = 64'd1 << EXTENT_SHIFT;
  localparam longint unsigned PortBytes = 64'(MEDIA_EXTENTS) << EXTENT_SHIFT;
  localparam longint unsigned HpaBytes = 64'd1 << HpaW;
  localparam int unsigned WatchdogCycles = 2000000;

  localparam logic [1:0] OutXbar = 2'd0;
  localparam logic [1:0] OutNdr  = 2'd1;
  localparam logic [1:0] OutDrs  = 2'd2;

  typedef struct packed {
    logic [1:0]          kind;
    dec_req_t            req;
    logic [HpaLineW-1:0] hpa;
    logic [31:0]         cycle;
  } exp_fwd_t;

  typedef struct packed {
    logic                hit;
    bireq_msg_t          msg;
    logic [HpaLineW-1:0] hpa;
  } exp_rev_t;

  logic clk;
  logic rst_n;

  // DUT ports
  logic                 regs_dec_cfg_valid;
  dec_cfg_t             regs_dec_cfg;
  logic                 dec_regs_cfg_done;
  dec_status_e          dec_regs_cfg_status;
  logic                 port_dec_req_valid;
  host_req_t            port_dec_req;
  logic                 dec_port_req_ready;
  logic                 dec_xbar_req_valid;
  dec_req_t             dec_xbar_req;
  logic [NUM_MEDIA-1:0] xbar_dec_req_full;
  logic                 dec_port_ndr_valid;
  logic                 dec_port_drs_valid;
  logic [TagW-1:0]      dec_port_local_tag;
  logic                 port_dec_ndr_ready;
  logic                 port_dec_drs_ready;
  logic                 port_dec_bireq_valid;
  bireq_msg_t           port_dec_bireq;
  logic                 dec_port_bireq_ready;
  logic                 dec_port_bireq_valid;
  host_bireq_t          dec_port_bireq;
  logic                 port_dec_bireq_ready;
  logic                 dec_port_birsp_valid;
  birsp_msg_t           dec_port_birsp;
  logic                 port_dec_birsp_ready;
  logic                 dec_ras_err_valid;
  err_rec_t             dec_ras_err;

  lpc_addr_decode #(
    .NUM_MEDIA    (NUM_MEDIA),
    .NUM_DECODERS (NUM_DECODERS),
    .MEDIA_EXTENTS(MEDIA_EXTENTS),
    .EXTENT_SHIFT (EXTENT_SHIFT)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_id             (HostW'(HostId)),
    .regs_dec_cfg_valid  (regs_dec_cfg_valid),
    .regs_dec_cfg        (regs_dec_cfg),
    .dec_regs_cfg_done   (dec_regs_cfg_done),
    .dec_regs_cfg_status (dec_regs_cfg_status),
    .port_dec_req_valid  (port_dec_req_valid),
    .port_dec_req        (port_dec_req),
    .dec_port_req_ready  (dec_port_req_ready),
    .dec_xbar_req_valid  (dec_xbar_req_valid),
    .dec_xbar_req        (dec_xbar_req),
    .xbar_dec_req_full   (xbar_dec_req_full),
    .dec_port_ndr_valid  (dec_port_ndr_valid),
    .dec_port_drs_valid  (dec_port_drs_valid),
    .dec_port_local_tag  (dec_port_local_tag),
    .port_dec_ndr_ready  (port_dec_ndr_ready),
    .port_dec_drs_ready  (port_dec_drs_ready),
    .port_dec_bireq_valid(port_dec_bireq_valid),
    .port_dec_bireq      (port_dec_bireq),
    .dec_port_bireq_ready(dec_port_bireq_ready),
    .dec_port_bireq_valid(dec_port_bireq_valid),
    .dec_port_bireq      (dec_port_bireq),
    .port_dec_bireq_ready(port_dec_bireq_ready),
    .dec_port_birsp_valid(dec_port_birsp_valid),
    .dec_port_birsp      (dec_port_birsp),
    .port_dec_birsp_ready(port_dec_birsp_ready),
    .dec_ras_err_valid   (dec_ras_err_valid),
    .dec_ras_err         (dec_ras_err)
  );


  // Scoreboard
  exp_fwd_t        fwd_expected [$];
  exp_rev_t        rev_expected [$];
  err_rec_t        err_expected [$];
  host_req_t       req_pending  [$];
  bireq_msg_t      rev_pending  [$];
  int unsigned     cycle;
  int unsigned     errors;
  int unsigned     fwd_checked;
  int unsigned     rev_checked;
  int unsigned     err_checked;
  int unsigned     cmd_checked;
  int unsigned     hits_checked;
  int unsigned     send_rate;
  int unsigned     ready_rate;
  bit              latency_check;
  bit              req_taken;
  bit              rev_taken;

  // Reference decoders, byte addresses
  class DecodeModel;
    bit              committed   [NUM_DECODERS];
    longint unsigned dec_base    [NUM_DECODERS];
    longint unsigned dec_size    [NUM_DECODERS];
    longint unsigned dec_dpa     [NUM_DECODERS];
    int unsigned     dec_ways    [NUM_DECODERS];
    longint unsigned dec_gran    [NUM_DECODERS];
    int unsigned     dec_targets [NUM_DECODERS][MaxWays];

    // Way count of a code
    static function int unsigned code_ways(logic [3:0] code);
      case (code)
        4'd0:    return 1;
        4'd1:    return 2;
        4'd2:    return 4;
        4'd3:    return 8;
        4'd4:    return 16;
        4'd8:    return 3;
        4'd9:    return 6;
        4'd10:   return 12;
        default: return 0;
      endcase
    endfunction

    static function logic [3:0] ways_code(int unsigned ways);
      case (ways)
        1:       return 4'd0;
        2:       return 4'd1;
        4:       return 4'd2;
        8:       return 4'd3;
        16:      return 4'd4;
        3:       return 4'd8;
        6:       return 4'd9;
        default: return 4'd10;
      endcase
    endfunction

    // Expected status of a command
    function dec_status_e status(dec_cfg_t cfg);
      longint unsigned base;
      longint unsigned size;
      longint unsigned dpa;
      longint unsigned per_port;
      int unsigned     ways;
      int unsigned     index;
      bit              shared_port;
      base  = 64'(cfg.hpa_base);
      size  = 64'(cfg.hpa_size);
      dpa   = 64'(cfg.dpa_base);
      index = 32'(cfg.index);
      ways  = code_ways(4'(cfg.ways));
      if (cfg.op != DEC_OP_COMMIT) begin
        return DEC_ST_OK;
      end
      if (index >= NUM_DECODERS || committed[index]) begin
        return DEC_ST_LOCKED;
      end
      if ((base % ExtentBytes) != 0 || (size % ExtentBytes) != 0 || (dpa % ExtentBytes) != 0) begin
        return DEC_ST_ALIGN;
      end
      if (ways == 0) begin
        return DEC_ST_WAYS;
      end
      if (32'(cfg.gran) > 6) begin
        return DEC_ST_GRAN;
      end
      if (size == 0 || (size % (64'(ways) * ExtentBytes)) != 0 || base + size > HpaBytes) begin
        return DEC_ST_SIZE;
      end
      per_port = size / 64'(ways);
      if (dpa + per_port > PortBytes) begin
        return DEC_ST_SIZE;
      end
      for (int unsigned p = 0; p < ways; p++) begin
        if (32'(cfg.targets[p]) >= NUM_MEDIA) begin
          return DEC_ST_TARGET;
        end
      end
      for (int unsigned p = 0; p < ways; p++) begin
        for (int unsigned q = p + 1; q < ways; q++) begin
          if (cfg.targets[p] == cfg.targets[q]) begin
            return DEC_ST_REPEAT;
          end
        end
      end
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (committed[d] && base < dec_base[d] + dec_size[d] &&
            dec_base[d] < base + size) begin
          return DEC_ST_OVERLAP_HPA;
        end
      end
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (committed[d]) begin
          shared_port = 1'b0;
          for (int unsigned p = 0; p < ways; p++) begin
            for (int unsigned q = 0; q < dec_ways[d]; q++) begin
              if (32'(cfg.targets[p]) == dec_targets[d][q]) begin
                shared_port = 1'b1;
              end
            end
          end
          if (shared_port && dpa < dec_dpa[d] + dec_size[d] / 64'(dec_ways[d]) &&
              dec_dpa[d] < dpa + per_port) begin
            return DEC_ST_OVERLAP_DPA;
          end
        end
      end
      return DEC_ST_OK;
    endfunction

    // Forward decode of one line
    function bit decode(logic [HpaLineW-1:0] hpa_line, output int unsigned home,
                        output longint unsigned local_line);
      longint unsigned hpa;
      longint unsigned offset;
      longint unsigned chunk;
      hpa = 64'(hpa_line) << LineOffsetW;
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (committed[d] && hpa >= dec_base[d] && hpa < dec_base[d] + dec_size[d]) begin
          offset     = hpa - dec_base[d];
          chunk      = offset / dec_gran[d];
          home       = dec_targets[d][32'(chunk % 64'(dec_ways[d]))];
          local_line = (dec_dpa[d] + (chunk / 64'(dec_ways[d])) * dec_gran[d] +
                        offset % dec_gran[d]) >> LineOffsetW;
          return 1'b1;
        end
      end
      home       = 0;
      local_line = 0;
      return 1'b0;
    endfunction

    // Reverse decode of a line
    function bit reverse(int unsigned home, longint unsigned local_line,
                         output longint unsigned hpa_line);
      longint unsigned dpa;
      longint unsigned rel;
      longint unsigned chunk;
      dpa = local_line << LineOffsetW;
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (committed[d] && dpa >= dec_dpa[d] &&
            dpa < dec_dpa[d] + dec_size[d] / 64'(dec_ways[d])) begin
          for (int unsigned p = 0; p < dec_ways[d]; p++) begin
            if (dec_targets[d][p] == home) begin
              rel      = dpa - dec_dpa[d];
              chunk    = (rel / dec_gran[d]) * 64'(dec_ways[d]) + 64'(p);
              hpa_line = (dec_base[d] + chunk * dec_gran[d] + rel % dec_gran[d]) >>
                         LineOffsetW;
              return 1'b1;
            end
          end
        end
      end
      hpa_line = 0;
      return 1'b0;
    endfunction

    // Record a taken command
    function void apply(dec_cfg_t cfg, dec_status_e result);
      int unsigned index;
      index = 32'(cfg.index);
      if (cfg.op == DEC_OP_UNCOMMIT && index < NUM_DECODERS) begin
        committed[index] = 1'b0;
      end else if (cfg.op == DEC_OP_COMMIT && result == DEC_ST_OK) begin
        committed[index]   = 1'b1;
        dec_base[index]    = 64'(cfg.hpa_base);
        dec_size[index]    = 64'(cfg.hpa_size);
        dec_dpa[index]     = 64'(cfg.dpa_base);
        dec_ways[index]    = code_ways(4'(cfg.ways));
        dec_gran[index]    = 64'd256 << cfg.gran;
        for (int unsigned p = 0; p < MaxWays; p++) begin
          dec_targets[index][p] = 32'(cfg.targets[p]);
        end
      end
    endfunction

    static function logic [DataW-1:0] random_data();
      logic [DataW-1:0] data;
      for (int unsigned w = 0; w < DataW / 32; w++) begin
        data[w*32+:32] = $urandom();
      end
      return data;
    endfunction
  endclass

  DecodeModel model;

  function automatic logic [HpaLineW-1:0] random_line_below(longint unsigned limit);
    longint unsigned pick;
    pick = {$urandom(), $urandom()} % (limit >> LineOffsetW);
    return HpaLineW'(pick);
  endfunction

  // Expected decoder output
  function automatic exp_fwd_t expect_request(host_req_t req);
    exp_fwd_t        item;
    int unsigned     home;
    longint unsigned local_line;
    bit              hit;
    meta_e           meta;
    hit  = model.decode(req.addr, home, local_line);
    meta = req.meta;
    if ((req.opcode == OP_RD && meta == META_WB) ||
        (req.opcode != OP_RD && (meta == META_S || meta == META_E))) begin
      meta = META_NC;
    end
    item.req = '{
      host:   HostW'(HostId),
      tag:    req.tag,
      opcode: req.opcode,
      meta:   meta,
      home:   MediaW'(home),
      line:   LocalLineW'(local_line),
      mask:   (req.opcode == OP_WR) ? '1 : req.mask,
      data:   req.data
    };
    item.hpa   = req.addr;
    item.cycle = cycle;
    if (hit && req.opcode != OP_RSV) begin
      item.kind = OutXbar;
    end else begin
      item.kind = (req.opcode == OP_RD) ? OutDrs : OutNdr;
    end
    return item;
  endfunction

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic fail(string text);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $fatal(1, "TEST FAILED");
    end
  endtask

  // Drive requests and BIREQs
  always @(negedge clk) begin
    if (!rst_n) begin
      port_dec_req_valid   = 1'b0;
      port_dec_bireq_valid = 1'b0;
    end else begin
      if (!port_dec_req_valid || req_taken) begin
        port_dec_req_valid = 1'b0;
        if (req_pending.size() != 0 && $urandom_range(99) < send_rate) begin
          port_dec_req       = req_pending.pop_front();
          port_dec_req_valid = 1'b1;
        end
      end
      if (!port_dec_bireq_valid || rev_taken) begin
        port_dec_bireq_valid = 1'b0;
        if (rev_pending.size() != 0 && $urandom_range(99) < send_rate) begin
          port_dec_bireq       = rev_pending.pop_front();
          port_dec_bireq_valid = 1'b1;
        end
      end
      req_taken = 1'b0;
      rev_taken = 1'b0;
    end
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      xbar_dec_req_full[m] = ($urandom_range(99) >= ready_rate);
    end
    port_dec_ndr_ready   = ($urandom_range(99) < ready_rate);
    port_dec_drs_ready   = ($urandom_range(99) < ready_rate);
    port_dec_bireq_ready = ($urandom_range(99) < ready_rate);
    port_dec_birsp_ready = ($urandom_range(99) < ready_rate);
  end

  // Check every output
  always @(posedge clk) begin
    exp_fwd_t        item;
    exp_rev_t        rev;
    longint unsigned hpa_line;
    int unsigned     home;
    if (rst_n) begin
      if (port_dec_req_valid && dec_port_req_ready) begin
        fwd_expected.push_back(expect_request(port_dec_req));
        req_taken = 1'b1;
      end
      if (port_dec_bireq_valid && dec_port_bireq_ready) begin
        home    = 32'(port_dec_bireq.home);
        rev.hit = model.reverse(home, 64'(port_dec_bireq.line), hpa_line);
        rev.msg = port_dec_bireq;
        rev.hpa = HpaLineW'(hpa_line);
        rev_expected.push_back(rev);
        rev_taken = 1'b1;
      end

      // Forward outputs
      if (dec_xbar_req_valid || (dec_port_ndr_valid && port_dec_ndr_ready) ||
          (dec_port_drs_valid && port_dec_drs_ready)) begin
        if (fwd_expected.size() == 0) begin
          fail("decoder output with nothing expected");
        end else begin
          item = fwd_expected.pop_front();
          fwd_checked++;
          if (dec_xbar_req_valid) begin
            hits_checked++;
            if (item.kind != OutXbar || dec_xbar_req != item.req) begin
              fail($sformatf("hpa %0h: got home %0d line %0h tag %0h, expected kind %0d home %0d line %0h",
                             {item.hpa, 6'd0}, dec_xbar_req.home, dec_xbar_req.line,
                             dec_xbar_req.tag, item.kind, item.req.home, item.req.line));
            end
          end else begin
            if (item.kind != (dec_port_ndr_valid ? OutNdr : OutDrs) ||
                dec_port_local_tag != item.req.tag) begin
              fail($sformatf("hpa %0h: local %s tag %0h, expected kind %0d tag %0h",
                             {item.hpa, 6'd0}, dec_port_ndr_valid ? "NDR" : "DRS",
                             dec_port_local_tag, item.kind, item.req.tag));
            end
            err_expected.push_back('{
              source: SRC_DECODE,
              kind:   (item.req.opcode == OP_RSV) ? ERR_BAD_OPCODE : ERR_DECODE_MISS,
              host:   HostW'(HostId),
              tag:    item.req.tag,
              port:   '0,
              addr:   {item.hpa, 6'd0}
            });
          end
          if (latency_check && cycle - item.cycle != 2) begin
            fail($sformatf("decode took %0d cycles", cycle - item.cycle));
          end
        end
      end

      // Reverse outputs
      if ((dec_port_bireq_valid && port_dec_bireq_ready) ||
          (dec_port_birsp_valid && port_dec_birsp_ready)) begin
        if (rev_expected.size() == 0) begin
          fail("reverse output with nothing expected");
        end else begin
          rev = rev_expected.pop_front();
          rev_checked++;
          if (dec_port_bireq_valid) begin
            if (!rev.hit || dec_port_bireq.addr != rev.hpa || dec_port_bireq.id != rev.msg.id) begin
              fail($sformatf("reverse home %0d line %0h: got hpa %0h, expected hit %0d hpa %0h",
                             rev.msg.home, rev.msg.line, {dec_port_bireq.addr, 6'd0},
                             rev.hit, {rev.hpa, 6'd0}));
            end
          end else begin
            if (rev.hit || dec_port_birsp.id != rev.msg.id || dec_port_birsp.poison ||
                dec_port_birsp.dirty || 32'(dec_port_birsp.host) != HostId ||
                dec_port_birsp.data != '0) begin
              fail($sformatf("reverse home %0d line %0h: unexpected miss answer",
                             rev.msg.home, rev.msg.line));
            end
            err_expected.push_back('{
              source: SRC_DECODE,
              kind:   ERR_DECODE_MISS,
              host:   HostW'(HostId),
              tag:    TagW'(rev.msg.id),
              port:   rev.msg.home,
              addr:   HpaW'({rev.msg.line, 6'd0})
            });
          end
        end
      end

      // Error records
      if (dec_ras_err_valid) begin
        if (err_expected.size() == 0) begin
          fail("error record with nothing expected");
        end else begin
          err_checked++;
          if (dec_ras_err != err_expected[0]) begin
            fail($sformatf("error record %p, expected %p", dec_ras_err, err_expected[0]));
          end
          void'(err_expected.pop_front());
        end
      end
    end
  end

  // Run and compare a command
  task automatic command(dec_cfg_t cfg, output dec_status_e status);
    dec_status_e expected;
    expected = model.status(cfg);
    @(negedge clk);
    regs_dec_cfg_valid = 1'b1;
    regs_dec_cfg       = cfg;
    @(negedge clk);
    regs_dec_cfg_valid = 1'b0;
    regs_dec_cfg       = '0;
    while (!dec_regs_cfg_done) begin
      @(negedge clk);
    end
    status = dec_regs_cfg_status;
    cmd_checked++;
    if (status != expected) begin
      fail($sformatf("command op %0d index %0d base %0h size %0h dpa %0h ways %0d gran %0d: status %s, expected %s",
                     cfg.op, cfg.index, cfg.hpa_base, cfg.hpa_size, cfg.dpa_base, cfg.ways,
                     cfg.gran, status.name(), expected.name()));
    end
    model.apply(cfg, expected);
  endtask

  task automatic uncommit_all();
    dec_cfg_t    cfg;
    dec_status_e status;
    for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
      cfg       = '0;
      cfg.op    = DEC_OP_UNCOMMIT;
      cfg.index = DecoderW'(d);
      command(cfg, status);
    end
  endtask

  // Random target permutation
  function automatic void random_targets(ref dec_cfg_t cfg, input int unsigned ways);
    int unsigned order [MaxMedia];
    int unsigned pick;
    int unsigned swap;
    for (int unsigned m = 0; m < MaxMedia; m++) begin
      order[m] = m % NUM_MEDIA;
    end
    for (int unsigned m = NUM_MEDIA - 1; m > 0; m--) begin
      pick        = $urandom_range(m);
      swap        = order[m];
      order[m]    = order[pick];
      order[pick] = swap;
    end
    for (int unsigned p = 0; p < MaxWays; p++) begin
      cfg.targets[p] = (p < ways) ? MediaW'(order[p % NUM_MEDIA]) : MediaW'($urandom());
    end
  endfunction

  function automatic int unsigned random_ways();
    int unsigned ways;
    do begin
      ways = DecodeModel::code_ways(4'($urandom_range(15)));
    end while (ways == 0 || ways > NUM_MEDIA);
    return ways;
  endfunction

  // Queue a request
  task automatic queue_request(logic [HpaLineW-1:0] line);
    host_req_t req;
    req.opcode = opcode_e'($urandom_range(9) == 0 ? 3 : $urandom_range(2));
    req.meta   = meta_e'($urandom_range(3));
    req.addr   = line;
    req.tag    = TagW'($urandom());
    req.mask   = {$urandom(), $urandom()};
    req.data   = DecodeModel::random_data();
    req_pending.push_back(req);
  endtask

  // Queue a BIREQ
  task automatic queue_round_trip(logic [HpaLineW-1:0] line);
    bireq_msg_t      msg;
    int unsigned     home;
    longint unsigned local_line;
    longint unsigned back;
    if (model.decode(line, home, local_line)) begin
      if (!model.reverse(home, local_line, back) || back != 64'(line)) begin
        fail($sformatf("model round trip of %0h gave %0h", {line, 6'd0}, back << 6));
      end
      msg.host = HostW'(HostId);
      msg.home = MediaW'(home);
      msg.line = LocalLineW'(local_line);
      msg.id   = BiIdW'($urandom());
      rev_pending.push_back(msg);
    end
  endtask

  task automatic queue_random_bireq();
    bireq_msg_t msg;
    msg.host = HostW'(HostId);
    msg.home = MediaW'($urandom_range(NUM_MEDIA - 1));
    msg.line = LocalLineW'({$urandom(), $urandom()} % (PortBytes >> LineOffsetW));
    msg.id   = BiIdW'($urandom());
    rev_pending.push_back(msg);
  endtask

  // Exercise every committed decoder: ends, neighbours, random lines
  task automatic queue_decoder_traffic(int unsigned randoms);
    longint unsigned first;
    longint unsigned last;
    for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
      if (model.committed[d]) begin
        first = model.dec_base[d] >> LineOffsetW;
        last  = ((model.dec_base[d] + model.dec_size[d]) >> LineOffsetW) - 1;
        queue_request(HpaLineW'(first));
        queue_request(HpaLineW'(last));
        queue_request(HpaLineW'(last + 1));
        if (first != 0) begin
          queue_request(HpaLineW'(first - 1));
        end
        queue_round_trip(HpaLineW'(first));
        queue_round_trip(HpaLineW'(last));
        for (int unsigned i = 0; i < randoms; i++) begin
          queue_request(HpaLineW'(first + ({$urandom(), $urandom()} % (last - first + 1))));
          queue_round_trip(HpaLineW'(first + ({$urandom(), $urandom()} % (last - first + 1))));
        end
        // Last lines near the top
        for (int unsigned i = 0; i < 2 * model.dec_ways[d]; i++) begin
          queue_request(HpaLineW'(last - ({$urandom(), $urandom()} %
                                          ((model.dec_gran[d] >> LineOffsetW) * model.dec_ways[d] * 2))));
        end
      end
    end
    for (int unsigned i = 0; i < randoms; i++) begin
      queue_request(random_line_below(HpaBytes));
      queue_random_bireq();
    end
  endtask

  task automatic drain();
    int unsigned idle;
    idle = 0;
    while (idle < 8) begin
      @(negedge clk);
      if (req_pending.size() == 0 && rev_pending.size() == 0 && fwd_expected.size() == 0 &&
          rev_expected.size() == 0 && err_expected.size() == 0 && !port_dec_req_valid &&
          !port_dec_bireq_valid) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  // Commit a layout whose decoder 0 uses the ways and granularity under test.
  // Decoder 0 sits at the top of the HPA space and of its ports.
  task automatic commit_layout(logic [3:0] ways_under_test, logic [2:0] gran_under_test);
    dec_cfg_t        cfg;
    dec_status_e     status;
    longint unsigned top;
    longint unsigned per_port;
    int unsigned     ways;
    top = HpaBytes;
    for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
      cfg       = '0;
      cfg.op    = DEC_OP_COMMIT;
      cfg.index = DecoderW'(d);
      if (d == 0) begin
        ways     = DecodeModel::code_ways(ways_under_test);
        cfg.ways = ways_e'(ways_under_test);
        cfg.gran = gran_e'(gran_under_test);
      end else begin
        ways     = random_ways();
        cfg.ways = ways_e'(DecodeModel::ways_code(ways));
        cfg.gran = gran_e'($urandom_range(6));
      end
      per_port     = 64'($urandom_range(1, 2)) * ExtentBytes;
      cfg.hpa_size = HpaW'(per_port * ways);
      top          = top - 64'($urandom_range(2)) * ExtentBytes * (d == 0 ? 0 : 1);
      cfg.hpa_base = HpaW'(top - per_port * ways);
      top          = top - per_port * ways;
      cfg.dpa_base = MaxLocalAddrW'(PortBytes - 2 * 64'(d) * ExtentBytes - per_port);
      random_targets(cfg, ways);
      command(cfg, status);
    end
  endtask

  // Near-legal random commands
  task automatic fuzz_commands(int unsigned count);
    dec_cfg_t    cfg;
    dec_status_e status;
    int unsigned ways;
    for (int unsigned i = 0; i < count; i++) begin
      cfg       = '0;
      cfg.op    = ($urandom_range(7) == 0) ? DEC_OP_UNCOMMIT : DEC_OP_COMMIT;
      cfg.index = DecoderW'($urandom_range(NUM_DECODERS < 8 ? NUM_DECODERS : 7));
      if ($urandom_range(9) == 0) begin
        cfg.ways = ways_e'($urandom_range(15));
        ways     = DecodeModel::code_ways(4'(cfg.ways));
      end else begin
        ways     = random_ways();
        cfg.ways = ways_e'(DecodeModel::ways_code(ways));
      end
      cfg.gran     = gran_e'(($urandom_range(19) == 0) ? 7 : $urandom_range(6));
      cfg.hpa_base = HpaW'(64'($urandom_range(40)) * ExtentBytes);
      cfg.hpa_size = HpaW'(64'($urandom_range(3)) * 64'(ways == 0 ? 1 : ways) * ExtentBytes);
      cfg.dpa_base = MaxLocalAddrW'(64'($urandom_range(MEDIA_EXTENTS)) * ExtentBytes);
      case ($urandom_range(19))
        0: cfg.hpa_base = cfg.hpa_base + HpaW'(64'(1) << $urandom_range(EXTENT_SHIFT - 1));
        1: cfg.hpa_size = cfg.hpa_size + HpaW'(ExtentBytes);
        2: cfg.dpa_base = cfg.dpa_base + MaxLocalAddrW'(64'(1) << $urandom_range(6, EXTENT_SHIFT - 1));
        3: cfg.hpa_base = HpaW'(HpaBytes - ExtentBytes);
        4: cfg.dpa_base = MaxLocalAddrW'(PortBytes);
        default: ;
      endcase
      random_targets(cfg, ways);
      if ($urandom_range(9) == 0) begin
        cfg.targets[$urandom_range(ways == 0 ? 0 : ways - 1)] = MediaW'($urandom());
      end
      command(cfg, status);
    end
  endtask

  // Directed rejections
  task automatic directed_commands();
    dec_cfg_t    base_cfg;
    dec_cfg_t    cfg;
    dec_status_e status;
    int unsigned ways;
    uncommit_all();
    ways                = (NUM_MEDIA >= 3) ? 3 : 1;
    base_cfg            = '0;
    base_cfg.op         = DEC_OP_COMMIT;
    base_cfg.index      = '0;
    base_cfg.ways       = ways_e'(DecodeModel::ways_code(ways));
    base_cfg.gran       = GRAN_1K;
    base_cfg.hpa_base   = HpaW'(4 * ExtentBytes);
    base_cfg.hpa_size   = HpaW'(2 * 64'(ways) * ExtentBytes);
    base_cfg.dpa_base   = MaxLocalAddrW'(2 * ExtentBytes);
    random_targets(base_cfg, ways);

    cfg = base_cfg;
    cfg.hpa_base[EXTENT_SHIFT-1] = 1'b1;
    command(cfg, status);

    cfg = base_cfg;
    cfg.hpa_size[6] = 1'b1;
    command(cfg, status);

    cfg = base_cfg;
    cfg.dpa_base[EXTENT_SHIFT-2] = 1'b1;
    command(cfg, status);

    cfg = base_cfg;
    cfg.ways = ways_e'(4'd5);
    command(cfg, status);

    cfg = base_cfg;
    cfg.ways = ways_e'(4'd15);
    command(cfg, status);

    cfg = base_cfg;
    cfg.gran = gran_e'(3'd7);
    command(cfg, status);

    cfg = base_cfg;
    cfg.hpa_size = '0;
    command(cfg, status);
    if (ways == 3) begin
      cfg = base_cfg;
      cfg.hpa_size = HpaW'(4 * ExtentBytes);
      command(cfg, status);
    end

    cfg = base_cfg;
    cfg.hpa_base = HpaW'(HpaBytes - ExtentBytes);
    command(cfg, status);

    cfg = base_cfg;
    cfg.dpa_base = MaxLocalAddrW'(PortBytes - ExtentBytes);
    command(cfg, status);
    if (NUM_MEDIA < MaxMedia) begin
      cfg = base_cfg;
      cfg.targets[ways-1] = MediaW'(NUM_MEDIA);
      command(cfg, status);
    end
    if (ways > 1) begin
      cfg = base_cfg;
      cfg.targets[ways-1] = cfg.targets[0];
      command(cfg, status);
    end
    if (NUM_DECODERS < 8) begin
      cfg = base_cfg;
      cfg.index = DecoderW'(NUM_DECODERS);
      command(cfg, status);
    end

    // Commit, then collide with it
    command(base_cfg, status);

    cfg = base_cfg;
    command(cfg, status);
    if (NUM_DECODERS > 1) begin
      cfg = base_cfg;
      cfg.index = 1;
      command(cfg, status);

      cfg = base_cfg;
      cfg.index = 1;
      cfg.hpa_base = HpaW'(64'(cfg.hpa_base) + ExtentBytes);
      command(cfg, status);

      cfg = base_cfg;
      cfg.index = 1;
      cfg.hpa_base = HpaW'(64'(cfg.hpa_base) + 64'(cfg.hpa_size));
      cfg.dpa_base = MaxLocalAddrW'(64'(cfg.dpa_base) + ExtentBytes);
      command(cfg, status);
      uncommit_all();
      command(base_cfg, status);
      // Same DPA on other ports
      if (NUM_MEDIA >= 2 * ways) begin
        cfg = base_cfg;
        cfg.index = 1;
        cfg.hpa_base = HpaW'(64'(cfg.hpa_base) + 64'(cfg.hpa_size));
        for (int unsigned p = 0; p < ways; p++) begin
          cfg.targets[p] = MediaW'((32'(base_cfg.targets[p]) + ways) % NUM_MEDIA);
        end
        command(cfg, status);
      end
      // Uncommit and commit again
      cfg = '0;
      cfg.op = DEC_OP_UNCOMMIT;
      cfg.index = 0;
      command(cfg, status);
      command(base_cfg, status);
    end
    uncommit_all();
  endtask

  // Main sequence
  initial begin
    errors               = 0;
    cycle                = 0;
    send_rate            = 80;
    ready_rate           = 80;
    latency_check        = 1'b0;
    req_taken            = 1'b0;
    rev_taken            = 1'b0;
    regs_dec_cfg_valid   = 1'b0;
    regs_dec_cfg         = '0;
    port_dec_req_valid   = 1'b0;
    port_dec_bireq_valid = 1'b0;
    model = new();
    for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
      model.committed[d] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_addr_decode: NUM_MEDIA %0d NUM_DECODERS %0d MEDIA_EXTENTS %0d EXTENT_SHIFT %0d",
             NUM_MEDIA, NUM_DECODERS, MEDIA_EXTENTS, EXTENT_SHIFT);

    $display("phase 1: directed commit checks");
    directed_commands();

    $display("phase 2: every way count and granularity");
    for (int unsigned w = 0; w < 16; w++) begin
      if (DecodeModel::code_ways(4'(w)) != 0) begin
        for (int unsigned g = 0; g < 7; g++) begin
          uncommit_all();
          commit_layout(4'(w), 3'(g));
          if (DecodeModel::code_ways(4'(w)) <= NUM_MEDIA && !model.committed[0]) begin
            fail($sformatf("layout for ways %0d gran %0d was not committed",
                           DecodeModel::code_ways(4'(w)), g));
          end
          send_rate  = 40 + $urandom_range(60);
          ready_rate = 30 + $urandom_range(70);
          queue_decoder_traffic(12);
          drain();
        end
        $display("  ways %0d done, %0d requests and %0d BIREQs checked", DecodeModel::code_ways(4'(w)),
                 fwd_checked, rev_checked);
      end
    end

    $display("phase 3: uncontended latency");
    send_rate     = 100;
    ready_rate    = 100;
    latency_check = 1'b1;
    queue_decoder_traffic(4);
    drain();
    latency_check = 1'b0;

    $display("phase 4: random commands with traffic");
    for (int unsigned round = 0; round < 20; round++) begin
      uncommit_all();
      fuzz_commands(30);
      send_rate  = 90;
      ready_rate = 70;
      queue_decoder_traffic(6);
      drain();
    end

    $display("commands %0d, decoder outputs %0d (%0d to homes), reverse %0d, records %0d",
             cmd_checked, fwd_checked, hits_checked, rev_checked, err_checked);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
