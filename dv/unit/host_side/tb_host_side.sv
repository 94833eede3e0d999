// Host side unit testbench

module tb_host_side;
  import lpc_pkg::*;

  parameter int unsigned NUM_HOSTS     = 4;
  parameter int unsigned NUM_MEDIA     = 8;
  parameter int unsigned NUM_DECODERS  = 2;
  parameter int unsigned MEDIA_EXTENTS = 16;
  parameter int unsigned EXTENT_SHIFT  = 14;
  parameter int unsigned REQ_CREDITS   = 16;
  parameter int unsigned XBAR_DEPTH    = 2;

  localparam longint unsigned ExtentBytes = 64'd1 << EXTENT_SHIFT;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned InitCycles = 40;
  localparam int unsigned RegulatedCycles = 6000;

  localparam int unsigned KindNdr = 0;
  localparam int unsigned KindDrs = 1;

  typedef struct packed {
    logic [1:0]       kind;
    logic             poison;
    logic [LoadW-1:0] load;
    logic [DataW-1:0] data;
  } exp_rsp_t;

  typedef struct packed {
    logic [31:0]      due;
    logic [1:0]       kind;
    logic [HostW-1:0] host;
    logic [TagW-1:0]  tag;
    logic             poison;
    logic [LoadW-1:0] load;
    logic [DataW-1:0] data;
  } home_rsp_t;

  typedef struct packed {
    logic [31:0] sent;
    dec_req_t    req;
  } exp_req_t;

  typedef struct packed {
    logic                valid;
    logic                hit;
    logic [HostW-1:0]    host;
    logic [HpaLineW-1:0] hpa;
    logic [MediaW-1:0]   home;
    logic [LocalLineW-1:0] line;
  } bi_slot_t;

  typedef struct packed {
    logic [31:0] due;
    host_birsp_t birsp;
  } host_birsp_item_t;

  logic clk;
  logic rst_n;

  // DUT ports
  logic        [NUM_HOSTS-1:0]                host_req_valid;
  host_req_t   [NUM_HOSTS-1:0]                host_req;
  logic        [NUM_HOSTS-1:0]                host_req_credit;
  logic        [NUM_HOSTS-1:0]                host_ndr_valid;
  host_ndr_t   [NUM_HOSTS-1:0]                host_ndr;
  logic        [NUM_HOSTS-1:0]                host_ndr_credit;
  logic        [NUM_HOSTS-1:0]                host_drs_valid;
  host_drs_t   [NUM_HOSTS-1:0]                host_drs;
  logic        [NUM_HOSTS-1:0]                host_drs_credit;
  logic        [NUM_HOSTS-1:0]                host_bireq_valid;
  host_bireq_t [NUM_HOSTS-1:0]                host_bireq;
  logic        [NUM_HOSTS-1:0]                host_bireq_credit;
  logic        [NUM_HOSTS-1:0]                host_birsp_valid;
  host_birsp_t [NUM_HOSTS-1:0]                host_birsp;
  logic        [NUM_HOSTS-1:0]                host_birsp_credit;
  logic        [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_req_valid;
  dec_req_t    [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_req;
  logic        [NUM_MEDIA-1:0][NUM_HOSTS-1:0] home_xbar_req_pop;
  logic        [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_birsp_valid;
  birsp_msg_t  [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_birsp;
  logic        [NUM_MEDIA-1:0][NUM_HOSTS-1:0] home_xbar_birsp_pop;
  logic        [NUM_MEDIA-1:0]                home_xbar_ndr_valid;
  ndr_msg_t    [NUM_MEDIA-1:0]                home_xbar_ndr;
  logic        [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_ndr_ready;
  logic        [NUM_MEDIA-1:0]                home_xbar_drs_valid;
  drs_msg_t    [NUM_MEDIA-1:0]                home_xbar_drs;
  logic        [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_drs_ready;
  logic        [NUM_MEDIA-1:0]                home_xbar_bireq_valid;
  bireq_msg_t  [NUM_MEDIA-1:0]                home_xbar_bireq;
  logic        [NUM_MEDIA-1:0][NUM_HOSTS-1:0] xbar_home_bireq_ready;
  logic                                       cap_port_init_done;
  logic        [NUM_HOSTS-1:0]                regs_dec_cfg_valid;
  dec_cfg_t    [NUM_HOSTS-1:0]                regs_dec_cfg;
  logic        [NUM_HOSTS-1:0]                dec_regs_cfg_done;
  dec_status_e [NUM_HOSTS-1:0]                dec_regs_cfg_status;
  logic        [NUM_HOSTS-1:0]                port_ras_err_valid;
  err_rec_t    [NUM_HOSTS-1:0]                port_ras_err;
  logic        [NUM_HOSTS-1:0]                dec_ras_err_valid;
  err_rec_t    [NUM_HOSTS-1:0]                dec_ras_err;

  lpc_host_side #(
    .NUM_HOSTS    (NUM_HOSTS),
    .NUM_MEDIA    (NUM_MEDIA),
    .NUM_DECODERS (NUM_DECODERS),
    .MEDIA_EXTENTS(MEDIA_EXTENTS),
    .EXTENT_SHIFT (EXTENT_SHIFT),
    .REQ_CREDITS  (REQ_CREDITS),
    .XBAR_DEPTH   (XBAR_DEPTH)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_req_valid       (host_req_valid),
    .host_req             (host_req),
    .host_req_credit      (host_req_credit),
    .host_ndr_valid       (host_ndr_valid),
    .host_ndr             (host_ndr),
    .host_ndr_credit      (host_ndr_credit),
    .host_drs_valid       (host_drs_valid),
    .host_drs             (host_drs),
    .host_drs_credit      (host_drs_credit),
    .host_bireq_valid     (host_bireq_valid),
    .host_bireq           (host_bireq),
    .host_bireq_credit    (host_bireq_credit),
    .host_birsp_valid     (host_birsp_valid),
    .host_birsp           (host_birsp),
    .host_birsp_credit    (host_birsp_credit),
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
    .cap_port_init_done   (cap_port_init_done),
    .regs_dec_cfg_valid   (regs_dec_cfg_valid),
    .regs_dec_cfg         (regs_dec_cfg),
    .dec_regs_cfg_done    (dec_regs_cfg_done),
    .dec_regs_cfg_status  (dec_regs_cfg_status),
    .port_ras_err_valid   (port_ras_err_valid),
    .port_ras_err         (port_ras_err),
    .dec_ras_err_valid    (dec_ras_err_valid),
    .dec_ras_err          (dec_ras_err),
    .regs_host_reg        (regs_host_reg)
  );

  // Decoder layout per host
  class Layout;
    longint unsigned base    [NUM_HOSTS][NUM_DECODERS];
    longint unsigned size    [NUM_HOSTS][NUM_DECODERS];
    longint unsigned dpa     [NUM_HOSTS][NUM_DECODERS];
    int unsigned     ways    [NUM_HOSTS][NUM_DECODERS];
    longint unsigned gran    [NUM_HOSTS][NUM_DECODERS];
    int unsigned     targets [NUM_HOSTS][NUM_DECODERS][MaxWays];

    function bit decode(int unsigned host, logic [HpaLineW-1:0] hpa_line,
                        output int unsigned home, output longint unsigned local_line);
      longint unsigned hpa;
      longint unsigned offset;
      longint unsigned chunk;
      hpa = 64'(hpa_line) << LineOffsetW;
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (hpa >= base[host][d] && hpa < base[host][d] + size[host][d]) begin
          offset     = hpa - base[host][d];
          chunk      = offset / gran[host][d];
          home       = targets[host][d][32'(chunk % 64'(ways[host][d]))];
          local_line = (dpa[host][d] + (chunk / 64'(ways[host][d])) * gran[host][d] +
                        offset % gran[host][d]) >> LineOffsetW;
          return 1'b1;
        end
      end
      home       = 0;
      local_line = 0;
      return 1'b0;
    endfunction

    function bit reverse(int unsigned host, int unsigned home, longint unsigned local_line,
                         output logic [HpaLineW-1:0] hpa_line);
      longint unsigned dpa_byte;
      longint unsigned rel;
      longint unsigned chunk;
      dpa_byte = local_line << LineOffsetW;
      for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
        if (dpa_byte >= dpa[host][d] && dpa_byte < dpa[host][d] + size[host][d] / 64'(ways[host][d])) begin
          for (int unsigned p = 0; p < ways[host][d]; p++) begin
            if (targets[host][d][p] == home) begin
              rel      = dpa_byte - dpa[host][d];
              chunk    = (rel / gran[host][d]) * 64'(ways[host][d]) + 64'(p);
              hpa_line = HpaLineW'((base[host][d] + chunk * gran[host][d] + rel % gran[host][d]) >>
                                   LineOffsetW);
              return 1'b1;
            end
          end
        end
      end
      hpa_line = '0;
      return 1'b0;
    endfunction

    function logic [HpaLineW-1:0] random_line(int unsigned host, bit in_window);
      int unsigned d;
      d = $urandom_range(NUM_DECODERS - 1);
      if (in_window) begin
        return HpaLineW'((base[host][d] + ({$urandom(), $urandom()} % size[host][d])) >>
                         LineOffsetW);
      end
      return HpaLineW'((base[host][d] + size[host][d] + 64'($urandom_range(255)) * 64) >>
                       LineOffsetW);
    endfunction

    static function logic [DataW-1:0] random_data();
      logic [DataW-1:0] data;
      for (int unsigned w = 0; w < DataW / 32; w++) begin
        data[w*32+:32] = $urandom();
      end
      return data;
    endfunction
  endclass

  Layout layout;

  // Scoreboard
  exp_rsp_t         rsp_expected [int];
  bit               tag_busy [int];
  exp_req_t         req_expected [NUM_MEDIA*NUM_HOSTS][$];
  err_rec_t         port_err_expected [NUM_HOSTS][$];
  err_rec_t         dec_err_expected [NUM_HOSTS][$];
  home_rsp_t        home_pending [NUM_MEDIA][$];
  bi_slot_t         bi_slots [NUM_MEDIA][1 << BiSlotW];
  host_bireq_t      host_bireq_seen [NUM_HOSTS][$];
  host_birsp_item_t host_birsp_queue [NUM_HOSTS][$];
  birsp_msg_t       birsp_expected [int];
  int unsigned      drs_sent_cycle [int];
  int unsigned      ndr_sent_cycle [int];

  int unsigned cycle;
  int unsigned errors;
  int unsigned req_credits [NUM_HOSTS];
  int unsigned last_send [NUM_HOSTS];
  int unsigned birsp_credits [NUM_HOSTS];
  int unsigned ndr_owed [NUM_HOSTS];
  int unsigned drs_owed [NUM_HOSTS];
  int unsigned bireq_owed [NUM_HOSTS];
  int unsigned sent_requests;
  int unsigned dup_requests;
  int unsigned home_requests;
  int unsigned responses;
  int unsigned local_responses;
  int unsigned bireqs_done;
  int unsigned birsps_done;
  int unsigned records;
  int unsigned drs_from_home [NUM_MEDIA];
  int unsigned send_rate;
  int unsigned dup_rate;
  int unsigned miss_rate;
  int unsigned pop_rate;
  int unsigned credit_rate;

  // Regulators and REQ credits
  qos_reg_cfg_t [NUM_HOSTS-1:0] regs_host_reg;
  bit                           regulated;
  int unsigned                  credits_seen [NUM_HOSTS];
  int unsigned bireq_rate;
  int unsigned birsp_pop_rate;
  int unsigned stray_rate;
  int unsigned stray_inflight [NUM_HOSTS][int];
  int unsigned strays_sent;
  int unsigned strays_dropped;
  int unsigned max_delay;
  bit          traffic_on;
  bit          latency_check;
  bit          one_host;
  bit          wire_credits;
  int unsigned wire_requests;
  int unsigned wire_birsps;
  int unsigned num_hosts;
  int unsigned num_media;

  function automatic int key(int unsigned host, logic [TagW-1:0] tag);
    return int'(host) * NumTags + int'(tag);
  endfunction

  // Records from the forward and reverse paths may interleave
  function automatic bit take_record(ref err_rec_t expected [$], input err_rec_t record);
    for (int unsigned i = 0; i < expected.size(); i++) begin
      if (expected[i] == record) begin
        expected.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $fatal(1, "TEST FAILED");
    end
  endtask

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

  // Hosts and homes drive their inputs between clock edges
  always @(negedge clk) begin
    home_rsp_t          item;
    bit                 sent_ndr;
    bit                 sent_drs;
    logic [BiSlotW-1:0] slot;
    int unsigned        host;
    int unsigned        bi_home;
    longint unsigned    bi_line;
    host_req_valid      = '0;
    host_ndr_credit     = '0;
    host_drs_credit     = '0;
    host_bireq_credit   = '0;
    host_birsp_valid    = '0;
    home_xbar_req_pop   = '0;
    home_xbar_birsp_pop = '0;
    home_xbar_ndr_valid = '0;
    home_xbar_drs_valid = '0;
    home_xbar_bireq_valid = '0;
    if (rst_n) begin
      for (int unsigned h = 0; h < num_hosts; h++) begin
        // Requests on REQ credits
        if (traffic_on && (req_credits[h] != 0 || (wire_credits && host_req_credit[h])) &&
            $urandom_range(99) < send_rate &&
            (!one_host || h == 0) && (!latency_check || cycle >= last_send[h] + 6)) begin
          last_send[h]          = cycle;
          host_req_valid[h]     = 1'b1;
          host_req[h].opcode    = opcode_e'(($urandom_range(39) == 0) ? 3 : $urandom_range(2));
          host_req[h].meta      = meta_e'($urandom_range(3));
          host_req[h].addr      = layout.random_line(h, $urandom_range(99) >= miss_rate);
          host_req[h].mask      = {$urandom(), $urandom()};
          host_req[h].data      = Layout::random_data();
          host_req[h].tag       = TagW'($urandom());
          if ($urandom_range(99) < dup_rate) begin
            // Reuse a busy tag
            for (int unsigned tries = 0; tries < 64; tries++) begin
              if (!tag_busy.exists(key(h, host_req[h].tag))) begin
                host_req[h].tag = TagW'($urandom());
              end
            end
          end else begin
            while (tag_busy.exists(key(h, host_req[h].tag))) begin
              host_req[h].tag = TagW'($urandom());
            end
          end
          wire_requests += 32'(req_credits[h] == 0);
          req_credits[h]--;
        end

        // Response credits to the port
        host_ndr_credit[h]   = ndr_owed[h] != 0 && $urandom_range(99) < credit_rate;
        host_drs_credit[h]   = drs_owed[h] != 0 && $urandom_range(99) < credit_rate;
        host_bireq_credit[h] = bireq_owed[h] != 0 && $urandom_range(99) < credit_rate;
        ndr_owed[h]   -= 32'(host_ndr_credit[h]);
        drs_owed[h]   -= 32'(host_drs_credit[h]);
        bireq_owed[h] -= 32'(host_bireq_credit[h]);

        // Queue a BIRSP that no BIREQ asked for, sometimes naming no home. A
        // known id is kept from this host's BIREQs until the port has dropped it.
        if (traffic_on && $urandom_range(999) < stray_rate) begin
          host_birsp_t stray;
          int unsigned stray_home;
          logic [BiSlotW-1:0] stray_slot;
          stray_home = $urandom_range((NUM_MEDIA < MaxMedia) ? NUM_MEDIA : MaxMedia - 1);
          stray_slot = BiSlotW'($urandom_range(15));
          if (stray_home >= NUM_MEDIA ||
              !(bi_slots[stray_home][stray_slot].valid &&
                32'(bi_slots[stray_home][stray_slot].host) == h)) begin
            stray = '{id: BiIdW'({4'(stray_home), stray_slot}), dirty: 1'($urandom()),
                      poison: 1'($urandom()), data: Layout::random_data()};
            host_birsp_queue[h].push_back('{due: cycle, birsp: stray});
            strays_sent++;
            if (stray_home < NUM_MEDIA) begin
              stray_inflight[h][int'(stray.id)]++;
              port_err_expected[h].push_back('{
                source: SRC_HOME,
                kind:   ERR_BI_UNEXPECTED,
                host:   HostW'(h),
                tag:    TagW'(stray.id),
                port:   MediaW'(stray_home),
                addr:   '0
              });
            end
          end
        end

        // BIRSPs on BIRSP credits
        if (host_birsp_queue[h].size() != 0 &&
            (birsp_credits[h] != 0 || (wire_credits && host_birsp_credit[h])) &&
            host_birsp_queue[h][0].due <= cycle) begin
          host_birsp_valid[h] = 1'b1;
          host_birsp[h]       = host_birsp_queue[h].pop_front().birsp;
          wire_birsps += 32'(birsp_credits[h] == 0);
          birsp_credits[h]--;
        end
      end

      for (int unsigned m = 0; m < num_media; m++) begin
        // Pop request heads, every BIRSP head
        for (int unsigned h = 0; h < num_hosts; h++) begin
          home_xbar_req_pop[m][h]   = xbar_home_req_valid[m][h] && $urandom_range(99) < pop_rate;
          home_xbar_birsp_pop[m][h] = xbar_home_birsp_valid[m][h] &&
                                      (birsp_pop_rate >= 100 || $urandom_range(99) < birsp_pop_rate);
        end

        // Send due responses
        sent_ndr = 1'b0;
        sent_drs = 1'b0;
        for (int unsigned i = 0; i < home_pending[m].size(); i++) begin
          item = home_pending[m][i];
          if (item.due <= cycle) begin
            if (item.kind == 2'(KindNdr) && !sent_ndr &&
                xbar_home_ndr_ready[m][int'(item.host)]) begin
              home_xbar_ndr_valid[m] = 1'b1;
              home_xbar_ndr[m] = '{host: item.host, tag: item.tag, poison: item.poison,
                                   load: item.load};
              sent_ndr = 1'b1;
              home_pending[m].delete(i);
              i--;
            end else if (item.kind == 2'(KindDrs) && !sent_drs &&
                         xbar_home_drs_ready[m][int'(item.host)]) begin
              home_xbar_drs_valid[m] = 1'b1;
              home_xbar_drs[m] = '{host: item.host, tag: item.tag, poison: item.poison,
                                   load: item.load, data: item.data};
              sent_drs = 1'b1;
              home_pending[m].delete(i);
              i--;
            end
          end
        end

        // Occasional back-invalidate
        slot = BiSlotW'($urandom_range((1 << BiSlotW) - 1));
        host = $urandom_range(num_hosts - 1);
        if (traffic_on && $urandom_range(999) < bireq_rate && !bi_slots[m][slot].valid &&
            xbar_home_bireq_ready[m][host] &&
            !stray_inflight[host].exists(int'({MediaW'(m), slot}))) begin
          home_xbar_bireq_valid[m] = 1'b1;
          home_xbar_bireq[m].host  = HostW'(host);
          home_xbar_bireq[m].home  = MediaW'(m);
          home_xbar_bireq[m].id    = BiIdW'({MediaW'(m), slot});
          bi_slots[m][slot].valid  = 1'b1;
          bi_slots[m][slot].host   = HostW'(host);
          bi_slots[m][slot].home   = MediaW'(m);
          bi_slots[m][slot].line   = LocalLineW'({$urandom(), $urandom()} %
                                                 ((64'(MEDIA_EXTENTS) * ExtentBytes) >> LineOffsetW));
          if ($urandom_range(3) != 0) begin
            // Aim at a local line
            for (int unsigned tries = 0; tries < 32; tries++) begin
              if (layout.decode(host, layout.random_line(host, 1'b1), bi_home, bi_line) &&
                  bi_home == m) begin
                bi_slots[m][slot].line = LocalLineW'(bi_line);
              end
            end
          end
          bi_slots[m][slot].hit = layout.reverse(host, m, 64'(bi_slots[m][slot].line),
                                                 bi_slots[m][slot].hpa);
          home_xbar_bireq[m].line = bi_slots[m][slot].line;
        end
      end
    end
  end

  // Check at the edge
  always @(posedge clk) begin
    exp_rsp_t    exp;
    exp_req_t    req_item;
    home_rsp_t   rsp_item;
    int unsigned home;
    longint unsigned local_line;
    int          k;
    bi_slot_t    slot;
    if (rst_n) begin
      for (int unsigned h = 0; h < num_hosts; h++) begin
        req_credits[h]   += 32'(host_req_credit[h]);
        birsp_credits[h] += 32'(host_birsp_credit[h]);
        credits_seen[h]  += 32'(host_req_credit[h]);

        // NDR and DRS at the host
        if (host_ndr_valid[h]) begin
          k = key(h, host_ndr[h].tag);
          ndr_owed[h]++;
          responses++;
          if (!rsp_expected.exists(k) || rsp_expected[k].kind != 2'(KindNdr)) begin
            fail($sformatf("host %0d: unexpected NDR tag %0h", h, host_ndr[h].tag));
          end else begin
            exp = rsp_expected[k];
            // A regulated host may see its own level above the home's
            if (host_ndr[h].poison != exp.poison ||
                (regulated ? host_ndr[h].load < exp.load : host_ndr[h].load != exp.load)) begin
              fail($sformatf("host %0d: NDR tag %0h poison %0d load %0d, expected %0d %0d", h,
                             host_ndr[h].tag, host_ndr[h].poison, host_ndr[h].load,
                             exp.poison, exp.load));
            end
            if (latency_check && ndr_sent_cycle.exists(k) && ndr_sent_cycle[k] + 2 != cycle) begin
              fail($sformatf("host %0d: NDR reached the host %0d cycles after the home sent it",
                             h, cycle - ndr_sent_cycle[k]));
            end
            ndr_sent_cycle.delete(k);
            rsp_expected.delete(k);
            tag_busy.delete(k);
          end
        end
        if (host_drs_valid[h]) begin
          k = key(h, host_drs[h].tag);
          drs_owed[h]++;
          responses++;
          if (!rsp_expected.exists(k) || rsp_expected[k].kind != 2'(KindDrs)) begin
            fail($sformatf("host %0d: unexpected DRS tag %0h", h, host_drs[h].tag));
          end else begin
            exp = rsp_expected[k];
            if (host_drs[h].poison != exp.poison || host_drs[h].data != exp.data ||
                (regulated ? host_drs[h].load < exp.load : host_drs[h].load != exp.load)) begin
              fail($sformatf("host %0d: DRS tag %0h poison %0d load %0d differs", h,
                             host_drs[h].tag, host_drs[h].poison, host_drs[h].load));
            end
            if (latency_check && drs_sent_cycle.exists(k) && drs_sent_cycle[k] + 2 != cycle) begin
              fail($sformatf("host %0d: DRS reached the host %0d cycles after the home sent it",
                             h, cycle - drs_sent_cycle[k]));
            end
            drs_sent_cycle.delete(k);
            rsp_expected.delete(k);
            tag_busy.delete(k);
          end
        end

        // BIREQ at the host
        if (host_bireq_valid[h]) begin
          bireq_owed[h]++;
          bireqs_done++;
          slot = bi_slots[int'(host_bireq[h].id[7:4])][host_bireq[h].id[3:0]];
          if (!slot.valid || !slot.hit || 32'(slot.host) != h || host_bireq[h].addr != slot.hpa) begin
            fail($sformatf("host %0d: BIREQ id %0h addr %0h, expected %0h", h, host_bireq[h].id,
                           {host_bireq[h].addr, 6'd0}, {slot.hpa, 6'd0}));
          end
          host_birsp_queue[h].push_back('{
            due:   cycle + $urandom_range(max_delay),
            birsp: '{id: host_bireq[h].id, dirty: 1'($urandom()), poison: 1'($urandom()),
                     data: Layout::random_data()}
          });
          birsp_expected[int'(host_bireq[h].id)] = '{
            host:   HostW'(h),
            id:     host_birsp_queue[h][$].birsp.id,
            dirty:  host_birsp_queue[h][$].birsp.dirty,
            poison: host_birsp_queue[h][$].birsp.poison,
            data:   host_birsp_queue[h][$].birsp.data
          };
        end

        // Error records
        if (port_ras_err_valid[h]) begin
          records++;
          if (!take_record(port_err_expected[h], port_ras_err[h])) begin
            fail($sformatf("host %0d: port record %p unexpected", h, port_ras_err[h]));
          end else if (port_ras_err[h].kind == ERR_BI_UNEXPECTED) begin
            strays_dropped++;
            k = int'(port_ras_err[h].tag);
            if (stray_inflight[h].exists(k)) begin
              stray_inflight[h][k] = stray_inflight[h][k] - 1;
              if (stray_inflight[h][k] == 0) begin
                stray_inflight[h].delete(k);
              end
            end
          end
        end
        if (dec_ras_err_valid[h]) begin
          records++;
          if (!take_record(dec_err_expected[h], dec_ras_err[h])) begin
            fail($sformatf("host %0d: decode record %p unexpected", h, dec_ras_err[h]));
          end
        end

        // Requests sent this cycle
        if (host_req_valid[h]) begin
          k = key(h, host_req[h].tag);
          sent_requests++;
          if (tag_busy.exists(k)) begin
            dup_requests++;
            port_err_expected[h].push_back('{
              source: SRC_HOST_PORT,
              kind:   ERR_TAG_DUPLICATE,
              host:   HostW'(h),
              tag:    host_req[h].tag,
              port:   '0,
              addr:   {host_req[h].addr, 6'd0}
            });
          end else begin
            tag_busy[k] = 1'b1;
            if (layout.decode(h, host_req[h].addr, home, local_line) &&
                host_req[h].opcode != OP_RSV) begin
              req_item.sent = cycle;
              req_item.req  = '{
                host:   HostW'(h),
                tag:    host_req[h].tag,
                opcode: host_req[h].opcode,
                meta:   host_req[h].meta,
                home:   MediaW'(home),
                line:   LocalLineW'(local_line),
                mask:   (host_req[h].opcode == OP_WR) ? '1 : host_req[h].mask,
                data:   host_req[h].data
              };
              if ((host_req[h].opcode == OP_RD && host_req[h].meta == META_WB) ||
                  (host_req[h].opcode != OP_RD &&
                   (host_req[h].meta == META_S || host_req[h].meta == META_E))) begin
                req_item.req.meta = META_NC;
              end
              req_expected[home*NUM_HOSTS+h].push_back(req_item);
            end else begin
              local_responses++;
              rsp_expected[k] = '{
                kind:   (host_req[h].opcode == OP_RD) ? 2'(KindDrs) : 2'(KindNdr),
                poison: 1'b1,
                load:   '0,
                data:   '0
              };
              dec_err_expected[h].push_back('{
                source: SRC_DECODE,
                kind:   (host_req[h].opcode == OP_RSV) ? ERR_BAD_OPCODE : ERR_DECODE_MISS,
                host:   HostW'(h),
                tag:    host_req[h].tag,
                port:   '0,
                addr:   {host_req[h].addr, 6'd0}
              });
            end
          end
        end
      end

      for (int unsigned m = 0; m < num_media; m++) begin
        for (int unsigned h = 0; h < num_hosts; h++) begin
          // Requests taken by the home
          if (home_xbar_req_pop[m][h]) begin
            home_requests++;
            if (req_expected[m*NUM_HOSTS+h].size() == 0) begin
              fail($sformatf("home %0d: unexpected request from host %0d", m, h));
            end else begin
              req_item = req_expected[m*NUM_HOSTS+h].pop_front();
              if (xbar_home_req[m][h] != req_item.req) begin
                fail($sformatf("home %0d host %0d: request tag %0h line %0h, expected tag %0h line %0h",
                               m, h, xbar_home_req[m][h].tag, xbar_home_req[m][h].line,
                               req_item.req.tag, req_item.req.line));
              end
              if (latency_check && cycle - req_item.sent != 4) begin
                fail($sformatf("home %0d: request head came %0d cycles after the host sent it",
                               m, cycle - req_item.sent));
              end
              rsp_item.due    = cycle + 1 + $urandom_range(max_delay);
              rsp_item.kind   = (req_item.req.opcode == OP_RD) ? 2'(KindDrs) : 2'(KindNdr);
              rsp_item.host   = HostW'(h);
              rsp_item.tag    = req_item.req.tag;
              rsp_item.poison = 1'($urandom_range(9) == 0);
              rsp_item.load   = LoadW'($urandom());
              rsp_item.data   = Layout::random_data();
              home_pending[m].push_back(rsp_item);
            end
          end

          // BIRSPs taken by the home
          if (home_xbar_birsp_pop[m][h]) begin
            birsps_done++;
            k    = int'(xbar_home_birsp[m][h].id);
            slot = bi_slots[m][xbar_home_birsp[m][h].id[3:0]];
            if (!slot.valid || 32'(slot.host) != h || 32'(xbar_home_birsp[m][h].id[7:4]) != m) begin
              fail($sformatf("home %0d: BIRSP id %0h from host %0d unexpected", m,
                             xbar_home_birsp[m][h].id, h));
            end else if (slot.hit) begin
              if (!birsp_expected.exists(k) || xbar_home_birsp[m][h] != birsp_expected[k]) begin
                fail($sformatf("home %0d: BIRSP id %0h differs from what host %0d sent", m, k, h));
              end
              birsp_expected.delete(k);
            end else begin
              if (xbar_home_birsp[m][h].poison || xbar_home_birsp[m][h].dirty ||
                  xbar_home_birsp[m][h].data != '0) begin
                fail($sformatf("home %0d: BIRSP for an unmapped line is not clean", m));
              end
            end
            bi_slots[m][xbar_home_birsp[m][h].id[3:0]].valid = 1'b0;
          end
        end

        // Home responses this cycle
        if (home_xbar_ndr_valid[m]) begin
          k = key(int'(home_xbar_ndr[m].host), home_xbar_ndr[m].tag);
          rsp_expected[k] = '{kind: 2'(KindNdr), poison: home_xbar_ndr[m].poison,
                              load: home_xbar_ndr[m].load, data: '0};
          ndr_sent_cycle[k] = cycle;
        end
        if (home_xbar_drs_valid[m]) begin
          k = key(int'(home_xbar_drs[m].host), home_xbar_drs[m].tag);
          drs_from_home[m]++;
          rsp_expected[k] = '{kind: 2'(KindDrs), poison: home_xbar_drs[m].poison,
                              load: home_xbar_drs[m].load, data: home_xbar_drs[m].data};
          drs_sent_cycle[k] = cycle;
        end

        // BIREQ miss answers and records
        if (home_xbar_bireq_valid[m] && !bi_slots[m][home_xbar_bireq[m].id[3:0]].hit) begin
          dec_err_expected[int'(home_xbar_bireq[m].host)].push_back('{
            source: SRC_DECODE,
            kind:   ERR_DECODE_MISS,
            host:   home_xbar_bireq[m].host,
            tag:    TagW'(home_xbar_bireq[m].id),
            port:   MediaW'(m),
            addr:   HpaW'({home_xbar_bireq[m].line, 6'd0})
          });
        end
      end
    end
  end

  // Program every decoder
  task automatic program_decoders();
    dec_cfg_t    cfg [NUM_HOSTS];
    int unsigned ways_choice [6];
    int unsigned count;
    longint unsigned next_base;
    ways_choice = '{1, 2, 4, 8, 3, 6};
    for (int unsigned d = 0; d < NUM_DECODERS; d++) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        int unsigned ways;
        int unsigned order [MaxMedia];
        int unsigned pick;
        int unsigned swap;
        do begin
          ways = ways_choice[(h + d) % 6];
          if (ways > NUM_MEDIA) begin
            ways = 1;
          end
        end while (0);
        next_base = 64'(h) * 64'd64 * ExtentBytes + 64'(d) * 64'd24 * ExtentBytes;
        for (int unsigned m = 0; m < MaxMedia; m++) begin
          order[m] = m % NUM_MEDIA;
        end
        for (int unsigned m = NUM_MEDIA - 1; m > 0; m--) begin
          pick        = $urandom_range(m);
          swap        = order[m];
          order[m]    = order[pick];
          order[pick] = swap;
        end
        layout.base[h][d] = next_base;
        layout.size[h][d] = 64'(ways) * ExtentBytes;
        layout.dpa[h][d]  = (64'(h) * 2 + 64'(d % 2)) * ExtentBytes;
        layout.ways[h][d] = ways;
        layout.gran[h][d] = 64'd256 << ((h + 3 * d) % 7);
        for (int unsigned p = 0; p < MaxWays; p++) begin
          layout.targets[h][d][p] = order[p % NUM_MEDIA];
        end
        cfg[h]          = '0;
        cfg[h].op       = DEC_OP_COMMIT;
        cfg[h].index    = DecoderW'(d);
        cfg[h].hpa_base = HpaW'(layout.base[h][d]);
        cfg[h].hpa_size = HpaW'(layout.size[h][d]);
        cfg[h].dpa_base = MaxLocalAddrW'(layout.dpa[h][d]);
        cfg[h].ways     = ways_e'(ways == 1 ? 0 : ways == 2 ? 1 : ways == 4 ? 2 : ways == 8 ? 3 :
                                  ways == 3 ? 8 : 9);
        cfg[h].gran     = gran_e'((h + 3 * d) % 7);
        for (int unsigned p = 0; p < MaxWays; p++) begin
          cfg[h].targets[p] = MediaW'(layout.targets[h][d][p]);
        end
      end
      // Decoders beyond the first use the second DPA extent of a host, so a
      // third decoder would overlap and is not used by this testbench.
      @(negedge clk);
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        regs_dec_cfg_valid[h] = (d < 2);
        regs_dec_cfg[h]       = cfg[h];
      end
      @(negedge clk);
      regs_dec_cfg_valid = '0;
      count = 0;
      while (count < NUM_HOSTS && d < 2) begin
        @(posedge clk);
        for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
          if (dec_regs_cfg_done[h]) begin
            count++;
            if (dec_regs_cfg_status[h] != DEC_ST_OK) begin
              fail($sformatf("host %0d decoder %0d: commit status %s", h, d,
                             dec_regs_cfg_status[h].name()));
            end
          end
        end
      end
      if (d >= 2) begin
        layout.size[0][d] = 0;
        for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
          layout.size[h][d] = 0;
        end
      end
    end
  endtask

  task automatic wait_idle();
    int unsigned idle;
    int unsigned pending;
    idle = 0;
    while (idle < 20) begin
      @(negedge clk);
      pending = rsp_expected.size() + tag_busy.size() + birsp_expected.size();
      for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
        pending += home_pending[m].size();
        for (int unsigned s = 0; s < (1 << BiSlotW); s++) begin
          pending += 32'(bi_slots[m][s].valid);
        end
      end
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        pending += port_err_expected[h].size() + dec_err_expected[h].size() +
                   host_birsp_queue[h].size();
      end
      idle = (pending == 0) ? idle + 1 : 0;
    end
  endtask

  // Forget in-flight state
  task automatic clear_state();
    rsp_expected.delete();
    tag_busy.delete();
    birsp_expected.delete();
    drs_sent_cycle.delete();
    ndr_sent_cycle.delete();
    for (int unsigned i = 0; i < NUM_MEDIA * NUM_HOSTS; i++) begin
      req_expected[i].delete();
    end
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      home_pending[m].delete();
      for (int unsigned s = 0; s < (1 << BiSlotW); s++) begin
        bi_slots[m][s] = '0;
      end
    end
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      port_err_expected[h].delete();
      dec_err_expected[h].delete();
      host_birsp_queue[h].delete();
      stray_inflight[h].delete();
      req_credits[h]   = 0;
      birsp_credits[h] = 0;
      last_send[h]     = 0;
      ndr_owed[h]      = $urandom_range(4, MaxHostCredits);
      drs_owed[h]      = $urandom_range(4, MaxHostCredits);
      bireq_owed[h]    = $urandom_range(4, MaxHostCredits);
    end
  endtask

  // Bring up and program
  task automatic start_up();
    repeat (InitCycles) @(negedge clk);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (req_credits[h] != 0 || birsp_credits[h] != 0) begin
        fail($sformatf("host %0d got credits before init done", h));
      end
    end
    program_decoders();
    cap_port_init_done = 1'b1;
    repeat (REQ_CREDITS + 4) @(negedge clk);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (req_credits[h] != REQ_CREDITS || birsp_credits[h] != 4) begin
        fail($sformatf("host %0d holds %0d REQ and %0d BIRSP credits after init", h,
                       req_credits[h], birsp_credits[h]));
      end
    end
  endtask

  task automatic run_stage(string name, int unsigned cycles);
    int unsigned start_requests;
    start_requests = sent_requests;
    cycles         = (cycles * 4) / NUM_HOSTS;
    $display("stage %s: send %0d%% dup %0d%% miss %0d%% pop %0d%% credit %0d%% delay %0d",
             name, send_rate, dup_rate, miss_rate, pop_rate, credit_rate, max_delay);
    traffic_on = 1'b1;
    repeat (cycles) @(negedge clk);
    traffic_on = 1'b0;
    wait_idle();
    $display("  %0d requests, %0d responses so far, %0d duplicates, %0d local, %0d BIREQs, %0d records",
             sent_requests - start_requests, responses, dup_requests, local_responses,
             bireqs_done, records);
  endtask

  // Main sequence
  initial begin
    int unsigned low;
    int unsigned high;
    layout             = new();
    errors             = 0;
    cycle              = 0;
    num_hosts          = NUM_HOSTS;
    num_media          = NUM_MEDIA;
    traffic_on         = 1'b0;
    latency_check      = 1'b0;
    one_host           = 1'b0;
    wire_credits       = 1'b0;
    wire_requests      = 0;
    wire_birsps        = 0;
    birsp_pop_rate     = 100;
    regs_dec_cfg_valid = '0;
    regs_dec_cfg       = '0;
    regs_host_reg      = '0;
    regulated          = 1'b0;
    cap_port_init_done = 1'b0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      req_credits[h]   = 0;
      last_send[h]     = 0;
      birsp_credits[h] = 0;
      ndr_owed[h]      = $urandom_range(4, MaxHostCredits);
      drs_owed[h]      = $urandom_range(4, MaxHostCredits);
      bireq_owed[h]    = $urandom_range(4, MaxHostCredits);
    end
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      drs_from_home[m] = 0;
      for (int unsigned s = 0; s < (1 << BiSlotW); s++) begin
        bi_slots[m][s] = '0;
      end
    end
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_host_side: NUM_HOSTS %0d NUM_MEDIA %0d NUM_DECODERS %0d REQ_CREDITS %0d XBAR_DEPTH %0d",
             NUM_HOSTS, NUM_MEDIA, NUM_DECODERS, REQ_CREDITS, XBAR_DEPTH);

    start_up();

    // Idle-home latency
    send_rate     = 5;
    dup_rate      = 0;
    miss_rate     = 0;
    pop_rate      = 100;
    credit_rate   = 100;
    bireq_rate    = 0;
    max_delay     = 0;
    one_host      = 1'b1;
    latency_check = 1'b1;
    run_stage("latency", 2000);
    latency_check = 1'b0;
    one_host      = 1'b0;

    // Full-rate mixed traffic
    send_rate   = 90;
    dup_rate    = 5;
    miss_rate   = 10;
    pop_rate    = 80;
    credit_rate = 90;
    bireq_rate  = 20;
    max_delay   = 12;
    run_stage("busy", 6000);

    // Slow homes and scarce credits
    send_rate   = 100;
    dup_rate    = 2;
    miss_rate   = 5;
    pop_rate    = 25;
    credit_rate = 30;
    bireq_rate  = 40;
    max_delay   = 40;
    run_stage("backpressure", 6000);

    // Unasked BIRSPs, which the ports drop
    send_rate   = 90;
    dup_rate    = 10;
    miss_rate   = 5;
    pop_rate    = 80;
    credit_rate = 90;
    bireq_rate  = 30;
    stray_rate  = 150;
    max_delay   = 12;
    run_stage("strays", 6000);
    stray_rate  = 0;
    $display("  %0d stray BIRSPs sent, %0d dropped with a record", strays_sent, strays_dropped);

    // Egress bottleneck, waits bounded by the arbiter checkers
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      drs_from_home[m] = 0;
    end
    send_rate   = 100;
    dup_rate    = 0;
    miss_rate   = 5;
    pop_rate    = 100;
    credit_rate = 35;
    bireq_rate  = 0;
    max_delay   = 30;
    run_stage("egress", 6000);
    low  = '1;
    high = 0;
    for (int unsigned m = 0; m < NUM_MEDIA; m++) begin
      low  = (drs_from_home[m] < low) ? drs_from_home[m] : low;
      high = (drs_from_home[m] > high) ? drs_from_home[m] : high;
    end
    $display("  DRS per home from %0d to %0d", low, high);

    // Regulated hosts
    regulated = 1'b1;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      regs_host_reg[h] = '{enable: 1'b1, rate: QosRateW'((h % 4 + 1) * 32'h1000), burst: 8'd2};
    end
    send_rate   = 100;
    dup_rate    = 0;
    miss_rate   = 5;
    pop_rate    = 100;
    credit_rate = 100;
    bireq_rate  = 0;
    max_delay   = 4;
    traffic_on  = 1'b1;
    repeat (300) @(negedge clk);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      credits_seen[h] = 0;
    end
    repeat (RegulatedCycles) @(negedge clk);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      real expected;
      expected = real'(RegulatedCycles) * real'(regs_host_reg[h].rate) / 65536.0;
      $display("  host %0d: %0d REQ credits in %0d cycles at rate 0x%0h, expected %0.1f", h,
               credits_seen[h], RegulatedCycles, regs_host_reg[h].rate, expected);
      if (real'(credits_seen[h]) > expected + 3.0 || real'(credits_seen[h]) < 0.97 * expected) begin
        fail($sformatf("host %0d: %0d REQ credits, regulated to %0.1f", h, credits_seen[h],
                       expected));
      end
    end
    traffic_on = 1'b0;
    regs_host_reg = '0;
    wait_idle();
    regulated = 1'b0;

    // Reset mid-traffic, restart
    $display("stage reset: reset under traffic");
    send_rate   = 90;
    dup_rate    = 5;
    miss_rate   = 10;
    pop_rate    = 60;
    credit_rate = 70;
    bireq_rate  = 30;
    max_delay   = 12;
    traffic_on  = 1'b1;
    repeat (500 + $urandom_range(500)) @(negedge clk);
    #2;
    rst_n              = 1'b0;
    traffic_on         = 1'b0;
    cap_port_init_done = 1'b0;
    clear_state();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start_up();
    run_stage("after reset", 3000);

    // Spend credits in the cycle of their wire
    send_rate      = 100;
    dup_rate       = 0;
    miss_rate      = 5;
    pop_rate       = 25;
    credit_rate    = 100;
    bireq_rate     = 400;
    birsp_pop_rate = 20;
    max_delay      = 0;
    wire_credits   = 1'b1;
    run_stage("credit wire", 3000);
    wire_credits   = 1'b0;
    birsp_pop_rate = 100;
    $display("  %0d REQs and %0d BIRSPs sent on the credit of their cycle", wire_requests,
             wire_birsps);
    if (wire_requests == 0 || wire_birsps == 0) begin
      fail("no REQ or no BIRSP was sent on the credit of its cycle");
    end

    $display("requests %0d (%0d duplicates), home requests %0d, responses %0d, BIREQs %0d, BIRSPs %0d, records %0d",
             sent_requests, dup_requests, home_requests, responses, bireqs_done, birsps_done,
             records);
    if (home_requests == 0 || dup_requests == 0 || local_responses == 0 ||
        (NUM_HOSTS * NUM_MEDIA > 1 && bireqs_done == 0) || strays_dropped == 0) begin
      fail("a traffic class was never exercised");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
