// Port rule monitors

  // First credit cycle after reset
  localparam longint PmReadyCycle = FEATURE_DC ? longint'(NUM_MEDIA * MEDIA_EXTENTS) + 2 : 3;
  localparam int unsigned PmBirspCredits = 4;
  localparam int unsigned PmChannels = 3;
  localparam int unsigned PmIdW = MEDIA_ID_WIDTH;

  typedef enum int {
    PM_NDR,
    PM_DRS,
    PM_BIREQ
  } pm_channel_e;

  // Cycle numbers after reset: cycle 1 starts at the first edge that samples rst_n high
  longint  pm_next_cycle;
  longint  pm_cycle;
  realtime pm_rise_time;
  bit      pm_rise_at_edge;
  bit      pm_ready_shift;
  logic    pm_prev_rst_n;

  initial begin
    pm_rise_time  = -1.0;
    pm_prev_rst_n = 1'b1;
  end

  always @(posedge rst_n) pm_rise_time = $realtime;

  // Spendable and recent credits
  int unsigned pm_avail[MaxHosts][PmChannels];
  bit          pm_credit_d1[MaxHosts][PmChannels];
  bit          pm_credit_d2[MaxHosts][PmChannels];

  // Hosts whose regulator was enabled since reset, which may withhold initial credits
  bit          pm_regulated[MaxHosts];

  // REQ and BIRSP credits held
  int unsigned pm_req_held[MaxHosts];
  int unsigned pm_birsp_held[MaxHosts];

  // Exact return at t + 2
  bit pm_credit_exact;
  bit pm_req_d1[MaxHosts];
  bit pm_req_d2[MaxHosts];
  bit pm_birsp_d1[MaxHosts];
  bit pm_birsp_d2[MaxHosts];
  longint unsigned pm_exact_req_checked;
  longint unsigned pm_exact_birsp_checked;

  // Forwardable reads, rready lows
  typedef struct {
    longint key;
    int     port;
    bit     read;
    bit     source;
    bit     counted;
  } pm_open_t;

  pm_open_t        pm_open[MaxHosts][int];
  int unsigned     pm_line_writes[longint];
  int              pm_line_reads[longint][$];
  longint unsigned pm_forward_bound[MaxMedia];
  longint unsigned pm_rready_low[MaxMedia];

  // Waiting manager beats
  bit         pm_aw_wait[MaxMedia];
  bit         pm_w_wait[MaxMedia];
  bit         pm_ar_wait[MaxMedia];
  logic [7:0] pm_aw_len[MaxMedia];
  logic [2:0] pm_aw_size[MaxMedia];
  logic [1:0] pm_aw_burst[MaxMedia];
  logic       pm_w_last[MaxMedia];
  logic [7:0] pm_ar_len[MaxMedia];
  logic [2:0] pm_ar_size[MaxMedia];
  logic [1:0] pm_ar_burst[MaxMedia];

  // Directed test logs
  typedef struct {
    longint      cycle;
    logic [15:0] addr;
    logic [31:0] data;
  } pm_apb_read_t;

  typedef struct {
    longint     cycle;
    logic [1:0] user;
    logic [1:0] resp;
  } pm_media_event_t;

  bit              pm_log;
  pm_apb_read_t    pm_apb_reads[$];
  pm_media_event_t pm_r_events[MaxMedia][$];
  pm_media_event_t pm_b_events[MaxMedia][$];
  longint          pm_req_events[MaxHosts][$];
  longint          pm_birsp_events[MaxHosts][$];
  bit              pm_irq_seen[longint];

  // Report a broken port rule
  function automatic void pm_fail(string rule, string text);
    tb_fail($sformatf("cycle %0d (cycle %0d after reset): %s: %s", cycle, pm_cycle, rule, text));
  endfunction

  function automatic string pm_channel_name(int channel);
    case (channel)
      PM_NDR: return "NDR";
      PM_DRS: return "DRS";
      default: return "BIREQ";
    endcase
  endfunction

  // Clear requests at reset
  function automatic void pm_reset();
    for (int h = 0; h < MaxHosts; h++) begin
      pm_open[h].delete();
      pm_req_held[h] = 0;
      pm_birsp_held[h] = 0;
      pm_regulated[h] = 1'b0;
      pm_req_d1[h] = 1'b0;
      pm_req_d2[h] = 1'b0;
      pm_birsp_d1[h] = 1'b0;
      pm_birsp_d2[h] = 1'b0;
      for (int c = 0; c < PmChannels; c++) begin
        pm_avail[h][c] = 0;
        pm_credit_d1[h][c] = 1'b0;
        pm_credit_d2[h][c] = 1'b0;
      end
    end
    pm_line_writes.delete();
    pm_line_reads.delete();
    for (int m = 0; m < MaxMedia; m++) begin
      pm_forward_bound[m] = 0;
      pm_rready_low[m] = 0;
      pm_aw_wait[m] = 1'b0;
      pm_w_wait[m] = 1'b0;
      pm_ar_wait[m] = 1'b0;
    end
  endfunction

  // Close a request
  function automatic void pm_close(int h, int tag);
    pm_open_t entry;
    if (!pm_open[h].exists(tag)) return;
    entry = pm_open[h][tag];
    pm_open[h].delete(tag);
    if (entry.key < 0) return;
    if (entry.source && pm_line_writes.exists(entry.key)) begin
      if (pm_line_writes[entry.key] > 1) pm_line_writes[entry.key]--;
      else pm_line_writes.delete(entry.key);
    end
    if (entry.read && pm_line_reads.exists(entry.key)) begin
      foreach (pm_line_reads[entry.key][i]) begin
        if (pm_line_reads[entry.key][i] == h * int'(NumTags) + tag) begin
          pm_line_reads[entry.key].delete(i);
          break;
        end
      end
      if (pm_line_reads[entry.key].size() == 0) pm_line_reads.delete(entry.key);
    end
  endfunction

  // Open a request and count the reads that a full write ahead of media can serve
  // A read counts once when its interval from REQ to DRS first overlaps that of a full
  // write to its line from REQ to NDR, which holds for every forwarded read.
  function automatic void pm_open_req(int h, host_req_t req);
    pm_open_t        entry;
    int              port;
    longint          local_addr;
    entry.key = -1;
    entry.port = -1;
    entry.read = req.opcode == OP_RD;
    entry.source = req.opcode == OP_WR && req.meta != META_WB;
    entry.counted = 1'b0;
    if (model != null && model.decode(h, longint'(req.addr) << LineOffsetW, port, local_addr) &&
        port >= 0 && port < int'(NUM_MEDIA)) begin
      entry.port = port;
      entry.key = (longint'(port) << 48) | (local_addr >> LineOffsetW);
    end
    pm_open[h][int'(req.tag)] = entry;
    if (entry.key < 0) return;
    if (entry.read) begin
      if (pm_line_writes.exists(entry.key)) begin
        pm_forward_bound[port]++;
        pm_open[h][int'(req.tag)].counted = 1'b1;
      end else begin
        pm_line_reads[entry.key].push_back(h * int'(NumTags) + int'(req.tag));
      end
    end else if (entry.source) begin
      pm_line_writes[entry.key] = pm_line_writes.exists(entry.key) ?
                                  pm_line_writes[entry.key] + 1 : 1;
      if (pm_line_reads.exists(entry.key)) begin
        foreach (pm_line_reads[entry.key][i]) begin
          automatic int rh = pm_line_reads[entry.key][i] / int'(NumTags);
          automatic int rt = pm_line_reads[entry.key][i] % int'(NumTags);
          pm_forward_bound[port]++;
          pm_open[rh][rt].counted = 1'b1;
        end
        pm_line_reads.delete(entry.key);
      end
    end
  endfunction

  always @(posedge clk) begin
    // Number the sampled cycle
    pm_cycle = pm_next_cycle;
    if (!rst_n) begin
      pm_next_cycle = 0;
      pm_rise_at_edge = 1'b0;
      pm_ready_shift = 1'b0;
    end else begin
      if (pm_next_cycle == 0) pm_rise_at_edge = pm_rise_time == $realtime;
      pm_next_cycle = pm_next_cycle + 1;
    end

    if (!rst_n || pm_cycle == 0) begin
      pm_reset();

      // Ready outputs low in reset
      if (!rst_n && pm_prev_rst_n === 1'b0 && (|media_bready || |media_rready)) begin
        pm_fail("media ready in reset", $sformatf("bready %b rready %b", media_bready,
                                                 media_rready));
      end
    end else begin
      // Note ENABLE writes
      if (FEATURE_QOS_REG && apb_psel && apb_penable && apb_pready === 1'b1 && apb_pwrite &&
          apb_pstrb[0] && apb_pwdata[0] && apb_paddr >= 16'h0180 &&
          apb_paddr < 16'h0180 + 16'(4 * NUM_HOSTS)) begin
        pm_regulated[$clog2(MaxHosts)'((apb_paddr - 16'h0180) >> 2)] = 1'b1;
      end

      // Initial REQ and BIRSP credits: none before the ready cycle, then one per cycle
      // for every host from it. A reset that rises at an edge may start cycle 1 there
      // or at the next edge. A regulator enabled before the return starts with a full
      // bucket, so only its first REQ credit is certain.
      if (pm_cycle == PmReadyCycle) pm_ready_shift = pm_rise_at_edge && host_req_credit[0] !== 1'b1;
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        automatic longint first = PmReadyCycle + longint'(pm_ready_shift);
        if (pm_cycle < first && (host_req_credit[h] === 1'b1 || host_birsp_credit[h] === 1'b1)) begin
          pm_fail("initial credits", $sformatf("host %0d: credit before cycle %0d (REQ %b BIRSP %b)",
                                               h, first, host_req_credit[h],
                                               host_birsp_credit[h]));
        end
        if (pm_cycle >= first && pm_cycle < first + longint'(REQ_CREDITS) &&
            (pm_cycle == first || !pm_regulated[h]) && host_req_credit[h] !== 1'b1) begin
          pm_fail("initial credits", $sformatf("host %0d: REQ credit low, initial credits run from cycle %0d for %0d cycles",
                                               h, first, REQ_CREDITS));
        end
        if (pm_cycle >= first && pm_cycle < first + longint'(PmBirspCredits) &&
            host_birsp_credit[h] !== 1'b1) begin
          pm_fail("initial credits", $sformatf("host %0d: BIRSP credit low, initial credits run from cycle %0d for %0d cycles",
                                               h, first, PmBirspCredits));
        end
      end

      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        automatic bit valid[PmChannels];
        automatic bit credit[PmChannels];
        valid[PM_NDR] = host_ndr_valid[h] === 1'b1;
        valid[PM_DRS] = host_drs_valid[h] === 1'b1;
        valid[PM_BIREQ] = host_bireq_valid[h] === 1'b1;
        credit[PM_NDR] = host_ndr_credit[h] === 1'b1;
        credit[PM_DRS] = host_drs_credit[h] === 1'b1;
        credit[PM_BIREQ] = host_bireq_credit[h] === 1'b1;

        // Spend response credits counted from two cycles after their return, and
        // lose those returned in cycle 1
        for (int c = 0; c < PmChannels; c++) begin
          if (pm_credit_d2[h][c]) pm_avail[h][c]++;
          if (valid[c]) begin
            if (pm_avail[h][c] == 0) begin
              pm_fail("response credits", $sformatf("%s to host %0d without a credit that the device counts",
                                                    pm_channel_name(c), h));
            end else begin
              pm_avail[h][c]--;
            end
          end
          pm_credit_d2[h][c] = pm_credit_d1[h][c];
          pm_credit_d1[h][c] = credit[c] && pm_cycle >= 2;
          if (pm_avail[h][c] + int'(pm_credit_d1[h][c]) + int'(pm_credit_d2[h][c]) > MaxHostCredits) begin
            pm_fail("response credits", $sformatf("host %0d returned more than %0d %s credits",
                                                  h, MaxHostCredits, pm_channel_name(c)));
          end
        end

        // Spend REQ and BIRSP credits
        if (host_req_credit[h] === 1'b1) pm_req_held[h]++;
        if (host_birsp_credit[h] === 1'b1) pm_birsp_held[h]++;
        if (host_req_valid[h] === 1'b1) begin
          if (pm_req_held[h] == 0) pm_fail("REQ credits", $sformatf("host %0d sent a REQ without a credit", h));
          else pm_req_held[h]--;
        end
        if (host_birsp_valid[h] === 1'b1) begin
          if (pm_birsp_held[h] == 0) begin
            pm_fail("BIRSP credits", $sformatf("host %0d sent a BIRSP without a credit", h));
          end else begin
            pm_birsp_held[h]--;
          end
        end

        // Check the return at t + 2
        if (pm_credit_exact) begin
          if ((host_req_credit[h] === 1'b1) != pm_req_d2[h]) begin
            pm_fail("REQ credit at t + 2", $sformatf("host %0d: REQ credit %b, REQ two cycles before %b",
                                                     h, host_req_credit[h], pm_req_d2[h]));
          end
          if ((host_birsp_credit[h] === 1'b1) != pm_birsp_d2[h]) begin
            pm_fail("BIRSP credit at t + 2", $sformatf("host %0d: BIRSP credit %b, BIRSP two cycles before %b",
                                                       h, host_birsp_credit[h], pm_birsp_d2[h]));
          end
          if (pm_req_d2[h]) pm_exact_req_checked++;
          if (pm_birsp_d2[h]) pm_exact_birsp_checked++;
        end
        pm_req_d2[h] = pm_req_d1[h];
        pm_req_d1[h] = host_req_valid[h] === 1'b1;
        pm_birsp_d2[h] = pm_birsp_d1[h];
        pm_birsp_d1[h] = host_birsp_valid[h] === 1'b1;

        // Follow requests for forwarding
        if (host_ndr_valid[h] === 1'b1) pm_close(h, int'(host_ndr[h].tag));
        if (host_drs_valid[h] === 1'b1) pm_close(h, int'(host_drs[h].tag));
        if (host_req_valid[h] === 1'b1 && !pm_open[h].exists(int'(host_req[h].tag))) begin
          pm_open_req(h, host_req[h]);
        end
      end

      for (int m = 0; m < int'(NUM_MEDIA); m++) begin
        // Check bready and rready
        if (pm_cycle <= 2) begin
          if (media_bready[m] !== 1'b0 || media_rready[m] !== 1'b0) begin
            pm_fail("media ready after reset", $sformatf("port %0d: bready %b rready %b, both low in cycles 1 and 2",
                                                         m, media_bready[m], media_rready[m]));
          end
        end else begin
          if (media_bready[m] !== 1'b1) pm_fail("bready", $sformatf("port %0d: bready low", m));
          if (media_rready[m] !== 1'b1) begin
            pm_rready_low[m]++;
            if (pm_rready_low[m] > pm_forward_bound[m]) begin
              pm_fail("rready", $sformatf("port %0d: %0d cycles with rready low, at most %0d reads can have been forwarded",
                                          m, pm_rready_low[m], pm_forward_bound[m]));
            end
          end
        end

        // Check ID and burst fields
        if (media_arvalid[m] === 1'b1 &&
            media_arid[m] !== media_araddr[m][LineOffsetW+:PmIdW]) begin
          pm_fail("media ID", $sformatf("port %0d: arid 0x%0h for araddr 0x%0h", m, media_arid[m],
                                        media_araddr[m]));
        end
        if (media_awvalid[m] === 1'b1 &&
            media_awid[m] !== media_awaddr[m][LineOffsetW+:PmIdW]) begin
          pm_fail("media ID", $sformatf("port %0d: awid 0x%0h for awaddr 0x%0h", m, media_awid[m],
                                        media_awaddr[m]));
        end
        if (pm_aw_wait[m] && (media_awlen[m] !== pm_aw_len[m] || media_awsize[m] !== pm_aw_size[m] ||
                              media_awburst[m] !== pm_aw_burst[m])) begin
          pm_fail("media AW stable", $sformatf("port %0d: AW burst fields changed before awready", m));
        end
        if (pm_ar_wait[m] && (media_arlen[m] !== pm_ar_len[m] || media_arsize[m] !== pm_ar_size[m] ||
                              media_arburst[m] !== pm_ar_burst[m])) begin
          pm_fail("media AR stable", $sformatf("port %0d: AR burst fields changed before arready", m));
        end
        if (pm_w_wait[m] && media_wlast[m] !== pm_w_last[m]) begin
          pm_fail("media W stable", $sformatf("port %0d: wlast changed before wready", m));
        end
        pm_aw_wait[m] = media_awvalid[m] === 1'b1 && media_awready[m] !== 1'b1;
        pm_ar_wait[m] = media_arvalid[m] === 1'b1 && media_arready[m] !== 1'b1;
        pm_w_wait[m] = media_wvalid[m] === 1'b1 && media_wready[m] !== 1'b1;
        pm_aw_len[m] = media_awlen[m];
        pm_aw_size[m] = media_awsize[m];
        pm_aw_burst[m] = media_awburst[m];
        pm_ar_len[m] = media_arlen[m];
        pm_ar_size[m] = media_arsize[m];
        pm_ar_burst[m] = media_arburst[m];
        pm_w_last[m] = media_wlast[m];
      end

      // Log events and APB reads
      if (pm_log) begin
        if (apb_psel && apb_penable && apb_pready === 1'b1 && !apb_pwrite) begin
          automatic pm_apb_read_t read;
          read.cycle = cycle - 1;
          read.addr = apb_paddr;
          read.data = apb_prdata;
          pm_apb_reads.push_back(read);
        end
        for (int h = 0; h < int'(NUM_HOSTS); h++) begin
          if (host_req_valid[h] === 1'b1) pm_req_events[h].push_back(cycle);
          if (host_birsp_valid[h] === 1'b1) pm_birsp_events[h].push_back(cycle);
        end
        for (int m = 0; m < int'(NUM_MEDIA); m++) begin
          automatic pm_media_event_t event_seen;
          event_seen.cycle = cycle;
          if (media_rvalid[m] && media_rready[m] === 1'b1) begin
            event_seen.user = media_ruser[m];
            event_seen.resp = media_rresp[m];
            pm_r_events[m].push_back(event_seen);
          end
          if (media_bvalid[m] && media_bready[m] === 1'b1) begin
            event_seen.user = '0;
            event_seen.resp = media_bresp[m];
            pm_b_events[m].push_back(event_seen);
          end
        end
        pm_irq_seen[cycle] = irq === 1'b1;
      end
    end
    pm_prev_rst_n = rst_n;
  end

  // Clear the directed logs
  function automatic void pm_log_clear();
    pm_apb_reads.delete();
    pm_irq_seen.delete();
    for (int h = 0; h < MaxHosts; h++) begin
      pm_req_events[h].delete();
      pm_birsp_events[h].delete();
    end
    for (int m = 0; m < MaxMedia; m++) begin
      pm_r_events[m].delete();
      pm_b_events[m].delete();
    end
  endfunction

  // Report the rready count
  final begin
    longint unsigned low;
    longint unsigned bound;
    low = 0;
    bound = 0;
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      low += pm_rready_low[m];
      bound += pm_forward_bound[m];
    end
    $display("[port monitors] %0d cycles with rready low since the last reset, %0d reads that can have been forwarded",
             low, bound);
  end
