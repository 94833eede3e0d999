// Corrected-error thresholds

  // Check one port's counters
  task automatic ras_ce_expect(input int port, input int count, input bit crossed,
                               input string what);
    logic [31:0] value;
    logic [31:0] legacy;
    logic [31:0] flags;
    cfg_read(RegCeCount + 16'(4 * port), value);
    cfg_read(RegCorrectedBase + 16'(4 * port), legacy);
    cfg_read(RegCeCrossed, flags);
    tb_check(value[15:0] == 16'(count) && legacy[15:0] == value[15:0],
             $sformatf("%s: CE_COUNT[%0d] %0d and CORRECTED %0d, expected %0d", what, port,
                       value[15:0], legacy[15:0], count));
    tb_check(flags[port] == crossed,
             $sformatf("%s: CE_CROSSED[%0d] %0d, expected %0d", what, port, flags[port], crossed));
  endtask

  // Expected threshold records
  task automatic ras_ce_records(input int port, input int expected, input string what);
    err_rec_t recs[$];
    int       others;
    wait_cycles(10);
    qr_take_records(SRC_MEDIA, ERR_CORRECTED, recs, others);
    tb_check(recs.size() == expected && others == 0,
             $sformatf("%s: %0d ERR_CORRECTED records and %0d others, expected %0d", what,
                       recs.size(), others, expected));
    foreach (recs[i]) begin
      tb_check(recs[i].port == MediaW'(port) && recs[i].host == 0 && recs[i].tag == 0 &&
               recs[i].addr == 0,
               $sformatf("%s: threshold record port %0d host %0d tag 0x%0h addr 0x%0h, expected port %0d and zeros",
                         what, recs[i].port, recs[i].host, recs[i].tag, recs[i].addr, port));
    end
  endtask

  // Read a corrected line
  task automatic ras_ce_reads(input hpa_line_t addr, input int count);
    for (int i = 0; i < count; i++) check_read(0, addr);
  endtask

  task automatic test_ras_ce();
    hpa_line_t   addr;
    int          port;
    int          other;
    longint      line;
    logic [31:0] status;

    u_watchdog.set_limit(120000);
    media_all(10, 30, 0, 1'b1);
    setup_default();
    addr = line_at(0, 0, 0, 200);
    qr_locate(0, addr, port, line);
    other = (port + 1) % NUM_MEDIA;
    shadow_full_write(0, addr, random_line());
    media_corrected(port, line, 1'b1);
    cfg_write(RegIrqStatus, IrqAll);

    // Reads past the threshold
    $display("[%0d] host reads against a threshold of 3 on port %0d", cycle, port);
    cfg_write(RegCeThreshold + 16'(4 * port), 32'd3);
    ras_ce_reads(addr, 2);
    ras_ce_expect(port, 2, 1'b0, "two corrected reads");
    ras_ce_records(port, 0, "below the threshold");
    cfg_read(RegIrqStatus, status);
    tb_check(!status[5], "CE_THRESHOLD set below the threshold");
    ras_ce_reads(addr, 1);
    ras_ce_expect(port, 3, 1'b1, "third corrected read");
    ras_ce_records(port, 1, "at the threshold");
    cfg_read(RegIrqStatus, status);
    tb_check(status[5], "CE_THRESHOLD not set at the crossing");
    cfg_write(RegIrqStatus, 32'h20);
    ras_ce_reads(addr, 2);
    ras_ce_expect(port, 5, 1'b1, "past the threshold");
    ras_ce_records(port, 0, "past the threshold");
    cfg_read(RegIrqStatus, status);
    tb_check(!status[5], "CE_THRESHOLD set again past the threshold");

    // Threshold at or below count
    cfg_write(RegCeThreshold + 16'(4 * port), 32'd5);
    cfg_write(RegCeThreshold + 16'(4 * port), 32'd2);
    ras_ce_records(port, 0, "threshold written at and below the count");

    // Clear, and the other ports were never touched
    cfg_write(RegCeClear, 32'h1 << port);
    ras_ce_expect(port, 0, 1'b0, "after CE_CLEAR");
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      if (m != port) ras_ce_expect(m, 0, 1'b0, "another port");
    end

    // Threshold 0
    cfg_write(RegCeThreshold + 16'(4 * port), 32'd0);
    ras_ce_reads(addr, 2);
    ras_ce_expect(port, 2, 1'b0, "threshold 0");
    ras_ce_records(port, 0, "threshold 0");
    cfg_write(RegCeClear, 32'h1 << port);

    // Scrub reads count too
    if (FEATURE_SCRUB) begin
      $display("[%0d] scrub reads against a threshold of 6 on port %0d", cycle, other);
      for (int l = 0; l < 6; l++) media_corrected(other, l, 1'b1);
      cfg_write(RegCeThreshold + 16'(4 * other), 32'd6);
      qr_scrub_start(64);
      qr_scrub_wait_progress(5, 5000);
      qr_scrub_stop();
      ras_ce_expect(other, 5, 1'b0, "five scrub reads");
      cfg_write(RegScrubInterval, 32'd4);
      cfg_write(RegScrubControl, 32'h1);
      qr_scrub_wait_progress(12, 5000);
      qr_scrub_stop();
      ras_ce_expect(other, 6, 1'b1, "six scrub reads");
      ras_ce_records(other, 1, "scrub reads at the threshold");

      // Host and scrub reads
      for (int l = 0; l < 6; l++) media_corrected(other, l, 1'b0);
      cfg_write(RegCeClear, 32'h1 << other);
      cfg_write(RegCeThreshold + 16'(4 * port), 32'd4);
      ras_ce_reads(addr, 2);
      for (int l = 0; l < 2; l++) media_corrected(port, l, 1'b1);
      qr_scrub_start(4);
      qr_scrub_wait_progress(4, 5000);
      qr_scrub_stop();
      ras_ce_expect(port, 4, 1'b1, "two host and two scrub reads");
      ras_ce_records(port, 1, "host and scrub reads at the threshold");
    end else begin
      $display("[%0d] scrub counts not checked: this build has no patrol scrub", cycle);
    end
    $display("[%0d] sanitize never reads, so it adds no count (checked in ras_poison_sanitize)",
             cycle);
  endtask
