// QoS and RAS test tasks

  // QoS registers
  localparam logic [15:0] RegRegRate      = 16'h0160;
  localparam logic [15:0] RegRegControl   = 16'h0180;
  localparam logic [15:0] RegLevelTracker = 16'h01A0;
  localparam logic [15:0] RegLevelQueue   = 16'h01A4;
  localparam logic [15:0] RegTrackerReserve = 16'h01C0;
  localparam logic [15:0] RegRbufReserve  = 16'h01E0;

  // REG_CONTROL fields
  localparam logic [31:0] RegControlEnable     = 32'h1;
  localparam int unsigned RegControlBurstShift = 8;
  localparam logic [31:0] RegControlReset      = 32'h0000_1000;

  // RAS registers
  localparam logic [15:0] RegScrubControl  = 16'h0400;
  localparam logic [15:0] RegScrubInterval = 16'h0404;
  localparam logic [15:0] RegScrubStatus   = 16'h0408;
  localparam logic [15:0] RegScrubProgress = 16'h040C;
  localparam logic [15:0] RegScrubPasses   = 16'h0410;
  localparam logic [15:0] RegCeClear       = 16'h0420;
  localparam logic [15:0] RegCeCrossed     = 16'h0424;
  localparam logic [15:0] RegCeThreshold   = 16'h0440;
  localparam logic [15:0] RegCeCount       = 16'h0480;
  localparam logic [31:0] IrqAll           = 32'h3F;

  // QoS and RAS port monitors
  bit              qr_record;
  longint unsigned qr_req_sum[MaxHosts][$];
  longint unsigned qr_credit_sum[MaxHosts][$];
  longint unsigned qr_level_count[MaxHosts][2][4];
  longint unsigned qr_rb_error_cycles;
  longint unsigned qr_r_errors;
  longint unsigned qr_b_errors;
  int              qr_latency[MaxHosts][$];

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit r_error = 1'b0;
      automatic bit b_error = 1'b0;

      // Count REQ transfers
      if (qr_record) begin
        for (int h = 0; h < int'(NUM_HOSTS); h++) begin
          automatic longint unsigned last = (qr_req_sum[h].size() == 0) ? 0 :
                                            qr_req_sum[h][qr_req_sum[h].size()-1];
          qr_req_sum[h].push_back(last + longint'(host_req_valid[h] === 1'b1));
          last = (qr_credit_sum[h].size() == 0) ? 0 : qr_credit_sum[h][qr_credit_sum[h].size()-1];
          qr_credit_sum[h].push_back(last + longint'(host_req_credit[h] === 1'b1));
        end
      end

      // Count load levels
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        if (host_ndr_valid[h] === 1'b1) qr_level_count[h][0][host_ndr[h].load]++;
        if (host_drs_valid[h] === 1'b1) qr_level_count[h][1][host_drs[h].load]++;
      end

      // Count R and B errors
      for (int m = 0; m < int'(NUM_MEDIA); m++) begin
        if (media_rvalid[m] && media_rready[m] === 1'b1 &&
            (media_ruser[m][0] || media_rresp[m][1])) begin
          r_error = 1'b1;
          qr_r_errors++;
        end
        if (media_bvalid[m] && media_bready[m] === 1'b1 && media_bresp[m][1]) begin
          b_error = 1'b1;
          qr_b_errors++;
        end
      end
      if (r_error && b_error) qr_rb_error_cycles++;
    end
  end

  // Restart the REQ records
  function automatic void qr_record_start();
    for (int h = 0; h < MaxHosts; h++) begin
      qr_req_sum[h].delete();
      qr_credit_sum[h].delete();
    end
    qr_record = 1'b1;
  endfunction

  function automatic void qr_level_clear();
    for (int h = 0; h < MaxHosts; h++) qr_level_count[h] = '{default: 0};
  endfunction

  // Nearest-rank percentile
  function automatic int qr_percentile(int values[$], int unsigned pct);
    int sorted[$] = values;
    int rank;
    if (sorted.size() == 0) return 0;
    sorted.sort();
    rank = (sorted.size() * int'(pct) + 99) / 100;
    if (rank < 1) rank = 1;
    return sorted[rank-1];
  endfunction

  // Extents on one port
  task automatic qr_region_on_port(int h, int d, int port, int unsigned first,
                                   int unsigned count,
                                   longint unsigned hpa_base = 64'h4_0000_0000);
    setup_region(h, d, hpa_base, 1, 256, port, longint'(first) << EXTENT_SHIFT, count);
  endtask

  // Two extents on port 0
  task automatic qr_regions_one_home();
    for (int h = 0; h < int'(NUM_HOSTS); h++) qr_region_on_port(h, 0, 0, 2 * h, 2);
    $display("[%0d] %0d regions on media port 0", cycle, NUM_HOSTS);
  endtask

  // Issue reads on a fraction of cycles (per mille) for a number of cycles and keep the
  // latency of each, from the cycle it was queued at the host to its DRS
  task automatic qr_paced_reads(int h, int unsigned permille, longint cycles);
    lpc_host_state st = hosts[h];
    int            tags[$];
    longint        queued[$];
    longint        stop = cycle + cycles;
    int unsigned   skipped = 0;
    while (cycle < stop || tags.size() != 0) begin
      for (int i = tags.size() - 1; i >= 0; i--) begin
        if (st.done[tags[i]]) begin
          qr_latency[h].push_back(int'(st.rsp_cycle[tags[i]] - queued[i]));
          tags.delete(i);
          queued.delete(i);
        end
      end
      if (cycle < stop && $urandom_range(0, 999) < permille) begin
        if (st.free_tags.size() != 0 && st.in_flight < st.max_in_flight) begin
          int tag;
          host_read(h, st.random_addr(), META_NC, tag);
          tags.push_back(tag);
          queued.push_back(cycle);
        end else begin
          skipped++;
        end
      end
      if (cycle > stop + 100000) begin
        tb_fail($sformatf("host %0d: %0d paced reads never answered", h, tags.size()));
        break;
      end
      @(posedge clk);
    end
    if (skipped != 0) tb_fail($sformatf("host %0d: %0d paced reads found no tag", h, skipped));
  endtask

  // Keep a read queue full
  task automatic qr_flood_reads(int h);
    hosts[h].max_in_flight = 1024;
    host_mix(h, 1, 0, 0);
    host_stream(h, 0);
  endtask

  // Check a masked register read
  task automatic qr_expect_reg(input logic [15:0] addr, input logic [31:0] expected,
                               input logic [31:0] mask, input string name);
    logic [31:0] value;
    bit          slverr;
    cfg_read_status(addr, value, slverr);
    tb_check(!slverr && (value & mask) == (expected & mask),
             $sformatf("%s (0x%04h): read 0x%08h slverr %0d, expected 0x%08h under 0x%08h",
                       name, addr, value, slverr, expected, mask));
  endtask

  // Scrub AR lines and cycles
  bit     qr_scrub_watch;
  longint qr_ar_line[MaxMedia][$];
  longint qr_ar_cycle[MaxMedia][$];

  always @(posedge clk) begin
    if (rst_n && qr_scrub_watch) begin
      for (int m = 0; m < int'(NUM_MEDIA); m++) begin
        if (media_arvalid[m] && media_arready[m] === 1'b1) begin
          qr_ar_line[m].push_back(longint'(media_araddr[m]) >> LineOffsetW);
          qr_ar_cycle[m].push_back(cycle);
        end
      end
    end
  end

  function automatic void qr_scrub_watch_start();
    for (int m = 0; m < MaxMedia; m++) begin
      qr_ar_line[m].delete();
      qr_ar_cycle[m].delete();
    end
    qr_scrub_watch = 1'b1;
  endfunction

  // Lines per media port
  function automatic longint qr_port_lines();
    return longint'(MEDIA_EXTENTS) << (EXTENT_SHIFT - LineOffsetW);
  endfunction

  // Start the scrub
  task automatic qr_scrub_start(input int unsigned interval);
    cfg_write(RegScrubInterval, interval);
    cfg_write(RegScrubControl, 32'h3);
  endtask

  // Stop the scrub
  task automatic qr_scrub_stop();
    logic [31:0] value;
    longint      start = cycle;
    cfg_write(RegScrubControl, 32'h0);
    forever begin
      cfg_read(RegScrubStatus, value);
      if (!value[0]) break;
      if (cycle - start > 10000) begin
        tb_fail("SCRUB_STATUS.BUSY stayed set after the scrub was stopped");
        break;
      end
    end
  endtask

  // Poll SCRUB_PROGRESS
  task automatic qr_scrub_wait_progress(input longint line, input longint limit);
    logic [31:0] value;
    longint      start = cycle;
    forever begin
      cfg_read(RegScrubProgress, value);
      if (longint'(value) >= line) break;
      if (cycle - start > limit) begin
        tb_fail($sformatf("SCRUB_PROGRESS never reached %0d, last read %0d", line, value));
        break;
      end
    end
  endtask

  // Split off matching records
  task automatic qr_take_records(input err_source_e source, input err_type_e kind,
                                 output err_rec_t picked[$], output int others);
    err_rec_t recs[$];
    cfg_drain_errors(recs);
    picked.delete();
    others = 0;
    foreach (recs[i]) begin
      if (recs[i].source == source && recs[i].kind == kind) picked.push_back(recs[i]);
      else others++;
    end
  endtask

  // Locate a host line
  function automatic void qr_locate(input int h, input hpa_line_t addr, output int port,
                                    output longint line);
    longint unsigned local_addr;
    if (!decode_hpa(h, longint'(addr) << LineOffsetW, port, local_addr)) begin
      tb_fail($sformatf("host %0d line 0x%0h decodes nowhere", h, addr));
      port = 0;
      line = 0;
      return;
    end
    line = longint'(local_addr >> LineOffsetW);
  endfunction
