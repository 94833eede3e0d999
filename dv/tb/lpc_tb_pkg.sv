// Lena-PMC testbench state

package lpc_tb_pkg;
  import lpc_pkg::*;

  // Host cache line states
  typedef enum int {
    LINE_I,
    LINE_S,
    LINE_E,
    LINE_M
  } line_state_e;

  // Response channel of a tag
  typedef enum int {
    RSP_NONE,
    RSP_NDR,
    RSP_DRS
  } rsp_kind_e;

  // Media read error kinds
  typedef enum int {
    MEDIA_OK,
    MEDIA_POISON,
    MEDIA_SLVERR,
    MEDIA_DECERR
  } media_err_e;

  typedef logic [HpaLineW-1:0] hpa_line_t;

  // Programmed decoder settings
  typedef struct {
    bit              valid;
    longint unsigned hpa_base;
    longint unsigned size;
    longint unsigned dpa_base;
    longint unsigned ways;
    longint unsigned gran;
    int unsigned     targets[MaxWays];
  } dec_info_t;

  // One APB transfer
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } apb_req_t;

  typedef struct {
    logic [31:0] rdata;
    bit          slverr;
    bit          ok;
  } apb_rsp_t;

  // Register addresses
  localparam logic [15:0] RegId            = 16'h0000;
  localparam logic [15:0] RegVersion       = 16'h0004;
  localparam logic [15:0] RegBuildSize     = 16'h0008;
  localparam logic [15:0] RegBuildTable    = 16'h000C;
  localparam logic [15:0] RegBuildFeatures = 16'h0010;
  localparam logic [15:0] RegBuildSf       = 16'h0014;
  localparam logic [15:0] RegScratch       = 16'h0018;
  localparam logic [15:0] RegStatus        = 16'h001C;
  localparam logic [15:0] RegIrqStatus     = 16'h0020;
  localparam logic [15:0] RegIrqEnable     = 16'h0024;
  localparam logic [15:0] RegWeightBase    = 16'h0100;
  localparam logic [15:0] RegTrackerQuota  = 16'h0120;
  localparam logic [15:0] RegRbufQuota     = 16'h0140;
  localparam logic [15:0] RegMbCommand     = 16'h0200;
  localparam logic [15:0] RegMbArg0        = 16'h0204;
  localparam logic [15:0] RegMbArg1        = 16'h0208;
  localparam logic [15:0] RegMbArg2        = 16'h020C;
  localparam logic [15:0] RegMbArg3        = 16'h0210;
  localparam logic [15:0] RegMbDoorbell    = 16'h0214;
  localparam logic [15:0] RegMbStatus      = 16'h0218;
  localparam logic [15:0] RegMbResult      = 16'h021C;
  localparam logic [15:0] RegErrLevel      = 16'h0300;
  localparam logic [15:0] RegErrPop        = 16'h0304;
  localparam logic [15:0] RegErrRecord0    = 16'h0308;
  localparam logic [15:0] RegErrRecord1    = 16'h030C;
  localparam logic [15:0] RegErrRecord2    = 16'h0310;
  localparam logic [15:0] RegErrDrops      = 16'h0314;
  localparam logic [15:0] RegCorrectedBase = 16'h0380;
  localparam logic [15:0] RegDecBase       = 16'h1000;

  // Decoder register offsets
  localparam logic [15:0] DecHpaBaseLo = 16'h00;
  localparam logic [15:0] DecHpaBaseHi = 16'h04;
  localparam logic [15:0] DecHpaSizeLo = 16'h08;
  localparam logic [15:0] DecHpaSizeHi = 16'h0C;
  localparam logic [15:0] DecDpaBaseLo = 16'h10;
  localparam logic [15:0] DecDpaBaseHi = 16'h14;
  localparam logic [15:0] DecWays      = 16'h18;
  localparam logic [15:0] DecGran      = 16'h1C;
  localparam logic [15:0] DecTargetsLo = 16'h20;
  localparam logic [15:0] DecTargetsHi = 16'h24;
  localparam logic [15:0] DecControl   = 16'h28;
  localparam logic [15:0] DecStatus    = 16'h2C;

  // Register fields
  localparam int unsigned StatusReady        = 0;
  localparam int unsigned StatusSanitizeBusy = 1;
  localparam int unsigned MbStatusBusy       = 0;
  localparam int unsigned MbStatusReady      = 1;
  localparam int unsigned DecStCommitted     = 0;
  localparam int unsigned DecStLocked        = 1;
  localparam int unsigned DecStBusy          = 2;

  // Clock, cycle and reset
  event   clk_tick;
  longint now;
  bit     rst_n_now;

  // Watchdog limit cycle
  longint watchdog_limit = 400000;

  // Configuration poll limit
  longint cfg_poll_limit = 400000;

  // APB queue and results
  apb_req_t    apb_q[$];
  longint      apb_tickets;
  apb_rsp_t    apb_results[longint];

  // State shared by the tests
  dec_info_t        dec_info[MaxHosts][MaxDecoders];
  bit               stream_stop;
  int unsigned      reset_count;
  logic [DataW-1:0] shadow[longint];

  // Shared error count
  int unsigned tb_errors;
  int unsigned tb_error_limit = 20;

  // Report one testbench check failure
  function automatic void tb_fail(string msg);
    tb_errors++;
    if (tb_errors <= tb_error_limit) $display("ERROR: %s", msg);
  endfunction

  // Mix 64 bits
  function automatic longint unsigned mix64(longint unsigned x);
    x = x + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  // Line data from a seed
  function automatic logic [DataW-1:0] hash_line(longint unsigned seed, longint unsigned a,
                                                  longint unsigned b);
    logic [DataW-1:0] line;
    for (int w = 0; w < DataW / 64; w++) begin
      line[w*64+:64] = mix64(seed ^ mix64(a * 64'd131 + b) ^ mix64(longint'(w) + 64'd977));
    end
    return line;
  endfunction

  // Random 512-bit value
  function automatic logic [DataW-1:0] random_line();
    logic [DataW-1:0] line;
    for (int w = 0; w < DataW / 32; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  // Random 64-bit byte mask
  function automatic logic [MaskW-1:0] random_mask();
    logic [MaskW-1:0] mask;
    case ($urandom_range(0, 5))
      0: mask = '1;
      1: mask = MaskW'(1) << $urandom_range(0, MaskW - 1);
      2: mask = {$urandom, $urandom} & {$urandom, $urandom};
      default: mask = {$urandom, $urandom};
    endcase
    return mask;
  endfunction

  // Host BFM state
  class lpc_host_state;
    int unsigned host;

    // Advertised response credits
    int unsigned ndr_credits = 64;
    int unsigned drs_credits = 64;
    int unsigned bireq_credits = 64;

    // Initial credit delay
    int unsigned credit_delay = 0;

    // Credit return hold percent
    int unsigned withhold_pct = 0;

    // Hold one channel's credits
    bit          hold_ndr;
    bit          hold_drs;
    bit          hold_bireq;

    // Request hold percent
    int unsigned stall_pct = 0;

    // Send each queued request from the falling edge, so that a REQ goes in
    // the cycle in which its credit arrives when the host holds none, answer a
    // BIRSP in the cycle of its credit once none is held, and count those sent so
    bit              send_on_credit;
    longint unsigned req_on_credit_count;
    longint unsigned birsp_on_credit_count;

    // Back-invalidate answer delay in cycles
    int unsigned bi_delay_min = 0;
    int unsigned bi_delay_max = 8;

    // Hold every back-invalidate answer while set, and poison dirty answers (clean
    // ones too while bi_poison_clean is set)
    bit          bi_hold;
    int unsigned bi_poison_pct = 0;
    bit          bi_poison_clean;

    // Lines whose next answer is dirty with the given data and poison, whatever the
    // host holds. A host that holds the line only shared breaks the host rules so.
    logic [DataW-1:0] bi_force_data[hpa_line_t];
    bit               bi_force_poison[hpa_line_t];

    // Answers ahead of the responder
    host_birsp_t birsp_inject[$];

    // Repeat an answer 1 to 8 cycles later, once per gap
    // The gaps list how many cycles after each repeat the same id came back in a BIREQ
    // to this host, where that was within 64 cycles.
    bit          bi_repeat;
    int unsigned bi_repeat_gap = 24;
    int unsigned bi_repeat_delay_min = 1;
    int unsigned bi_repeat_delay_max = 8;
    longint unsigned birsp_repeat_count;
    longint      repeat_cycle[int];
    int          repeat_gaps[$];

    // Open BIREQs and last answers
    int unsigned bi_open;
    host_birsp_t birsp_log[$];

    // Last BIREQ and BIRSP per line
    longint      bireq_cycle[hpa_line_t];
    longint      birsp_cycle[hpa_line_t];
    bit          birsp_dirty[hpa_line_t];
    longint unsigned birsp_dirty_count;

    // Tags and flow
    int unsigned pool_size = NumTags;
    int unsigned max_in_flight = 64;
    int unsigned free_tags[$];
    int unsigned epoch;

    // Requests waiting for credit
    host_req_t issue_q[$];

    // Percent of the cycles with an NDR or DRS of a pool tag in which a request
    // with that tag is sent beside it, and the number sent on each channel
    int unsigned     reuse_pct = 0;
    longint unsigned reuse_ndr_count;
    longint unsigned reuse_drs_count;

    // Shared lines that a reused tag goes to when the list is not empty, and the
    // shared reads and writebacks sent that way
    hpa_line_t       reuse_lines[$];
    longint unsigned reuse_shared_read_count;
    longint unsigned reuse_writeback_count;

    // Held credits to let back one at a time, and the NDR and DRS credits the
    // device holds for this host
    int unsigned ndr_release;
    int unsigned drs_release;
    int unsigned bireq_release;
    int unsigned ndr_credits_device;
    int unsigned drs_credits_device;

    // One request sent a number of cycles after the cycle of the next released
    // credit of its channel, with the cycles seen
    bit          armed_valid;
    bit          armed_dropped;
    bit          armed_drs;
    host_req_t   armed_req;
    int unsigned armed_delay;
    longint      armed_due;
    longint      armed_credit_cycle;
    longint      armed_sent_cycle;

    // Per-tag bookkeeping
    int          expect_count[NumTags];
    bit          pool_tag[NumTags];
    bit          done[NumTags];
    opcode_e     tag_op[NumTags];
    meta_e       tag_meta[NumTags];
    hpa_line_t   tag_addr[NumTags];
    bit          tag_fill[NumTags];
    rsp_kind_e   rsp_kind[NumTags];
    logic [DataW-1:0] rsp_data[NumTags];
    bit          rsp_poison[NumTags];
    longint      sent_cycle[NumTags];
    longint      rsp_cycle[NumTags];
    int unsigned in_flight;
    int unsigned req_credits_held;
    int unsigned birsp_credits_held;
    bit          credits_loaded;

    // Counters
    longint unsigned issued;
    longint unsigned sent;
    longint unsigned ndr_seen;
    longint unsigned drs_seen;
    longint unsigned bireq_seen;
    longint unsigned birsp_sent;
    longint unsigned poison_seen;

    // Shared-line cache
    line_state_e      line_state[hpa_line_t];
    logic [DataW-1:0] line_data[hpa_line_t];
    logic [MaskW-1:0] line_dirty[hpa_line_t];
    logic [DataW-1:0] wb_data[hpa_line_t];
    int unsigned      wb_tag[hpa_line_t];
    int unsigned      line_out[hpa_line_t];
    int unsigned      fill_count[hpa_line_t];
    bit               fill_bi[hpa_line_t];

    // Random stream settings
    longint unsigned region_base[$];
    longint unsigned region_lines[$];
    int unsigned read_weight = 1;
    int unsigned write_weight = 0;
    int unsigned partial_weight = 0;

    function new(int unsigned index);
      host = index;
      reset_tags();
    endfunction

    // Reset the tag pool
    function void reset_tags();
      free_tags.delete();
      for (int t = 0; t < NumTags; t++) begin
        expect_count[t] = 0;
        pool_tag[t] = 1'b0;
        done[t] = 1'b0;
        tag_fill[t] = 1'b0;
      end
      for (int t = 0; t < int'(pool_size); t++) free_tags.push_back(t);
      in_flight = 0;
      issue_q.delete();
      armed_valid = 1'b0;
      ndr_release = 0;
      drs_release = 0;
      bireq_release = 0;
      line_state.delete();
      line_data.delete();
      line_dirty.delete();
      line_out.delete();
      birsp_inject.delete();
      bi_force_data.delete();
      bi_force_poison.delete();
      birsp_log.delete();
      repeat_cycle.delete();
      bi_open = 0;
      wb_data.delete();
      wb_tag.delete();
      fill_count.delete();
      fill_bi.delete();
      epoch++;
    endfunction

    // Take a random tag
    function int take_tag();
      int unsigned pick;
      int unsigned tag;
      if (free_tags.size() == 0) return -1;
      pick = $urandom_range(0, free_tags.size() - 1);
      tag = free_tags[pick];
      free_tags[pick] = free_tags[free_tags.size()-1];
      void'(free_tags.pop_back());
      pool_tag[tag] = 1'b1;
      return int'(tag);
    endfunction

    // Reserve a tag
    function void claim_tag(int unsigned tag);
      foreach (free_tags[i]) begin
        if (free_tags[i] == tag) begin
          free_tags.delete(i);
          break;
        end
      end
    endfunction

    // Queue one request
    function void push(host_req_t req, bit from_pool, bit fill);
      open_tag(req, from_pool, fill);
      issue_q.push_back(req);
    endfunction

    // Arm a request
    function void arm(host_req_t req, bit on_drs, int unsigned delay);
      armed_valid = 1'b1;
      armed_dropped = 1'b0;
      armed_drs = on_drs;
      armed_req = req;
      armed_delay = delay;
      armed_due = -1;
      armed_credit_cycle = -1;
      armed_sent_cycle = -1;
    endfunction

    // Tag reusable beside response
    function bit reuse_ok(int unsigned tag);
      return expect_count[tag] == 1 && pool_tag[tag] && tag < pool_size;
    endfunction

    // Build a shared read, or a writeback of a line held modified, for a reused
    // tag. Only a line with nothing outstanding from this host is taken.
    function bit reuse_shared_request(int unsigned tag, output host_req_t req);
      hpa_line_t   addr;
      line_state_e state;
      req.tag = TagW'(tag);
      req.mask = '1;
      for (int attempt = 0; attempt < 4; attempt++) begin
        addr = reuse_lines[$urandom_range(0, reuse_lines.size() - 1)];
        if (line_out.exists(addr) || wb_pending(addr) || fill_count.exists(addr)) continue;
        state = line_state.exists(addr) ? line_state[addr] : LINE_I;
        req.addr = addr;

        // Store and write back
        if (state == LINE_E) begin
          line_data[addr][63:0] = {$urandom, $urandom};
          line_state[addr] = LINE_M;
          state = LINE_M;
        end
        if (state == LINE_M) begin
          req.opcode = OP_WR;
          req.meta = META_WB;
          req.data = line_data[addr];
          reuse_writeback_count++;
        end else begin
          req.opcode = OP_RD;
          req.meta = ($urandom_range(0, 1) == 0) ? META_S : META_E;
          req.data = random_line();
          reuse_shared_read_count++;
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Stream request for a reused tag
    function host_req_t reuse_request(int unsigned tag);
      host_req_t   req;
      int unsigned total = read_weight + write_weight + partial_weight;
      int unsigned pick = $urandom_range(0, (total == 0) ? 0 : total - 1);
      if (reuse_lines.size() != 0 && reuse_shared_request(tag, req)) return req;
      req.tag = TagW'(tag);
      req.meta = META_NC;
      req.addr = random_addr();
      req.data = random_line();
      req.mask = '1;
      if (pick < read_weight || total == 0) begin
        req.opcode = OP_RD;
      end else if (pick < read_weight + write_weight) begin
        req.opcode = OP_WR;
      end else begin
        req.opcode = OP_WRP;
        req.mask = random_mask();
      end
      return req;
    endfunction

    // Open a reused-tag request
    function void reuse_open(host_req_t req);
      bit fill = req.opcode == OP_RD && req.meta inside {META_S, META_E};
      claim_tag(32'(req.tag));
      open_tag(req, 1'b1, fill);

      // Give up the copy
      if (req.meta == META_WB) begin
        wb_tag[req.addr] = 32'(req.tag);
        wb_data[req.addr] = req.data;
      end
      if (fill || req.meta == META_WB) begin
        line_state.delete(req.addr);
        line_data.delete(req.addr);
        line_dirty.delete(req.addr);
      end
    endfunction

    // Mark a tag outstanding
    function void open_tag(host_req_t req, bit from_pool, bit fill);
      int unsigned tag = 32'(req.tag);
      expect_count[tag]++;
      pool_tag[tag] = from_pool;
      done[tag] = 1'b0;
      tag_op[tag] = req.opcode;
      tag_meta[tag] = req.meta;
      tag_addr[tag] = req.addr;
      tag_fill[tag] = fill;
      rsp_kind[tag] = RSP_NONE;
      in_flight++;
      issued++;
      if (fill) fill_count[req.addr]++;
      if (line_out.exists(req.addr)) line_out[req.addr]++;
      else line_out[req.addr] = 1;
    endfunction

    // Writeback outstanding
    function bit wb_pending(hpa_line_t addr);
      return wb_tag.exists(addr);
    endfunction

    // Record a response
    function void response(rsp_kind_e kind, int unsigned tag, bit poison,
                           logic [DataW-1:0] data, longint cycle);
      hpa_line_t addr;
      if (expect_count[tag] <= 0) begin
        tb_fail($sformatf("host %0d: response for tag 0x%03x that is not outstanding",
                          host, tag));
        return;
      end
      if ((kind == RSP_DRS) != (tag_op[tag] == OP_RD)) begin
        tb_fail($sformatf("host %0d: tag 0x%03x opcode %s answered on %s", host, tag,
                          tag_op[tag].name(), kind.name()));
      end
      expect_count[tag]--;
      rsp_kind[tag] = kind;
      rsp_poison[tag] = poison;
      rsp_data[tag] = data;
      rsp_cycle[tag] = cycle;
      done[tag] = 1'b1;
      if (poison) poison_seen++;
      addr = tag_addr[tag];
      if (line_out.exists(addr)) begin
        if (line_out[addr] <= 1) line_out.delete(addr);
        else line_out[addr]--;
      end

      // Fill or drop the copy
      if (tag_fill[tag]) begin
        if (fill_count.exists(addr) && fill_count[addr] > 0) fill_count[addr]--;
        if (!poison && !(fill_bi.exists(addr) && fill_bi[addr])) begin
          line_state[addr] = (tag_meta[tag] == META_E) ? LINE_E : LINE_S;
          line_data[addr] = data;
          line_dirty.delete(addr);
        end
        if (fill_count.exists(addr) && fill_count[addr] == 0) begin
          fill_count.delete(addr);
          fill_bi.delete(addr);
        end
        tag_fill[tag] = 1'b0;
      end

      // Close a writeback
      if (wb_tag.exists(addr) && wb_tag[addr] == tag && kind == RSP_NDR) begin
        wb_tag.delete(addr);
        wb_data.delete(addr);
      end

      if (expect_count[tag] == 0) begin
        in_flight--;
        if (pool_tag[tag] && tag < pool_size) free_tags.push_back(tag);
        pool_tag[tag] = 1'b0;
      end
    endfunction

    // Random stream line
    function hpa_line_t random_addr();
      longint unsigned total = 0;
      longint unsigned pick;
      foreach (region_lines[i]) total += region_lines[i];
      pick = {$urandom, $urandom} % total;
      foreach (region_lines[i]) begin
        if (pick < region_lines[i]) return hpa_line_t'(region_base[i] + pick);
        pick -= region_lines[i];
      end
      return hpa_line_t'(region_base[0]);
    endfunction
  endclass

  // Media BFM state
  class lpc_media_state;
    int unsigned port;

    // Latency after the address
    int unsigned lat_min = 40;
    int unsigned lat_max = 40;

    // Channel hold percent
    int unsigned aw_stall_pct = 0;
    int unsigned w_stall_pct = 0;
    int unsigned b_stall_pct = 0;
    int unsigned ar_stall_pct = 0;
    int unsigned r_stall_pct = 0;

    // Reorder across IDs
    bit reorder = 1'b1;

    // Hold every ready low
    bit freeze_ar;
    bit freeze_aw;

    // Raise AWREADY, WREADY and ARREADY only in one cycle of every ready_period, when
    // not zero
    int unsigned ready_period = 0;

    // Contents by line index
    bit               init_random = 1'b1;
    longint unsigned  seed;
    logic [DataW-1:0] mem[longint];
    media_err_e       read_error[longint];
    bit               corrected[longint];
    bit               write_error[longint];

    // Hold R beats of a line
    bit               hold_r[longint];

    // Counters
    longint unsigned ar_count;
    longint unsigned aw_count;
    longint unsigned w_count;
    longint unsigned r_count;
    longint unsigned b_count;
    int unsigned     reads_out;
    int unsigned     pending;
    int unsigned     reads_out_max;
    longint          last_ar_cycle;
    longint          last_ar_line;
    longint          last_aw_line;
    longint          last_r_cycle;
    longint          first_ar_valid_cycle = -1;

    function new(int unsigned index);
      port = index;
    endfunction

    // Value of a line
    function logic [DataW-1:0] line_value(longint line);
      if (mem.exists(line)) return mem[line];
      if (!init_random) return '0;
      return hash_line(seed, longint'(port), line);
    endfunction

    // Apply one masked write
    function void write_line(longint line, logic [DataW-1:0] data, logic [MaskW-1:0] strb,
                             bit poison);
      logic [DataW-1:0] value = line_value(line);
      for (int b = 0; b < MaskW; b++) begin
        if (strb[b]) value[b*8+:8] = data[b*8+:8];
      end
      mem[line] = value;
      if (&strb) read_error.delete(line);
      if (poison) read_error[line] = MEDIA_POISON;
    endfunction
  endclass

  lpc_host_state  hosts[MaxHosts];
  lpc_media_state medias[MaxMedia];

  // Print every model state
  function automatic void tb_dump_state(int unsigned num_hosts, int unsigned num_media);
    for (int h = 0; h < int'(num_hosts); h++) begin
      $display("  host %0d: %0d in flight, %0d queued, %0d REQ credits, %0d sent, %0d NDR, %0d DRS",
               h, hosts[h].in_flight, hosts[h].issue_q.size(), hosts[h].req_credits_held,
               hosts[h].sent, hosts[h].ndr_seen, hosts[h].drs_seen);
    end
    for (int m = 0; m < int'(num_media); m++) begin
      $display("  media %0d: %0d open, %0d reads out, AR %0d R %0d AW %0d W %0d B %0d", m,
               medias[m].pending, medias[m].reads_out, medias[m].ar_count, medias[m].r_count,
               medias[m].aw_count, medias[m].w_count, medias[m].b_count);
    end
  endfunction

  // Build every state object
  function automatic void tb_state_init(longint unsigned seed, bit init_random);
    for (int h = 0; h < MaxHosts; h++) hosts[h] = new(h);
    for (int m = 0; m < MaxMedia; m++) begin
      medias[m] = new(m);
      medias[m].seed = seed;
      medias[m].init_random = init_random;
    end
  endfunction

endpackage
