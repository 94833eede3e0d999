// RAS cases of the configuration testbench

  localparam logic [15:0] AddrScrubControl = 16'h0400;
  localparam logic [15:0] AddrScrubInterval = 16'h0404;
  localparam logic [15:0] AddrScrubStatus = 16'h0408;
  localparam logic [15:0] AddrScrubProgress = 16'h040C;
  localparam logic [15:0] AddrScrubPasses = 16'h0410;
  localparam logic [15:0] AddrCeClear = 16'h0420;
  localparam logic [15:0] AddrCeCrossed = 16'h0424;
  localparam logic [15:0] AddrCeThreshold = 16'h0440;
  localparam logic [15:0] AddrCeCount = 16'h0480;

  localparam int IrqBits = 6;
  localparam int IrqScrubWrap = 4;
  localparam int IrqCeThreshold = 5;

  // Scrub reads per home
  longint scrub_at     [NUM_MEDIA][$];
  int     scrub_line_at[NUM_MEDIA][$];
  int     scrub_visits [NUM_MEDIA][ScrubLines];

  function automatic void home_scrub_issue(int m, bg_op_t op);
    if (int'(op.line) >= int'(ScrubLines)) begin
      fail($sformatf("home %0d got a scrub read of line %0d past the port", m, op.line));
      return;
    end
    scrub_at[m].push_back(cycle);
    scrub_line_at[m].push_back(int'(op.line));
    scrub_visits[m][op.line]++;
  endfunction

  function automatic void scrub_log_clear();
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) begin
      scrub_at[m].delete();
      scrub_line_at[m].delete();
      /*verilator unroll_disable*/
      for (int l = 0; l < ScrubLines; l++) scrub_visits[m][l] = 0;
    end
  endfunction

  // First FREE run
  function automatic int free_run(int m, int count);
    /*verilator unroll_disable*/
    for (int e = 0; e + count <= int'(MEDIA_EXTENTS); e++) begin
      bit all_free;
      all_free = 1'b1;
      /*verilator unroll_disable*/
      for (int i = 0; i < count; i++) begin
        if (ms[m*MEDIA_EXTENTS+e+i] != M_FREE) all_free = 1'b0;
      end
      if (all_free) return m * int'(MEDIA_EXTENTS) + e;
    end
    return -1;
  endfunction

  // Pop every record
  task automatic drain_records(output int count);
    logic [31:0] level;
    err_rec_t    rec;
    bit          valid;
    count = 0;
    forever begin
      repeat (4) @(posedge clk);
      apb_read(AddrErrLevel, level);
      if (level == 0) break;
      pop_record(rec, valid);
      if (valid) count++;
    end
  endtask

  // Pulse a corrected flag
  task automatic corrected_pulses(input int m, input int count);
    /*verilator unroll_disable*/
    repeat (count) begin
      @(negedge clk);
      home_regs_corrected[m] = 1'b1;
    end
    @(negedge clk);
    home_regs_corrected[m] = 1'b0;
  endtask

  // Records kept or counted
  task automatic test_drop_counting();
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    int          received;
    int          home_pulses;
    int          stray;
    err_rec_t    unused_rec[$];
    int          unused_prod[$];
    $display("test drop_counting: media-side losses and register drops in the same cycles");
    drain_records(stray);
    apb_write(AddrIrqStatus, 32'h3F);

    // Same-cycle home losses
    apb_read(AddrErrDrops, drops_before);
    @(negedge clk);
    home_drop = '1;
    @(negedge clk);
    home_drop = '0;
    @(negedge clk);
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m += 2) home_drop[m] = 1'b1;
    @(negedge clk);
    home_drop = '0;
    home_pulses = NUM_MEDIA + (NUM_MEDIA + 1) / 2;
    repeat (6) @(posedge clk);
    apb_read(AddrErrDrops, drops_after);
    if (drops_after - drops_before != 32'(home_pulses)) begin
      fail($sformatf("ERR_DROPS grew by %0d for %0d media-side losses", drops_after - drops_before,
                     home_pulses));
    end
    read_expect(AddrIrqStatus, 32'(IrqDrop), "IRQ_STATUS after media-side losses");
    apb_write(AddrIrqStatus, 32'(IrqDrop));

    // Four cycles of records
    apb_read(AddrErrDrops, drops_before);
    fork
      begin
        /*verilator unroll_disable*/
        for (int i = 0; i < 4; i++) begin
          produce('1, 32'(1000 + 100 * i), unused_rec, unused_prod);
        end
      end
      begin
        @(negedge clk);
        home_drop = '1;
        repeat (7) @(negedge clk);
        home_drop = '0;
      end
    join
    drain_records(received);
    apb_read(AddrErrDrops, drops_after);
    if (int'(drops_after - drops_before) + received != 4 * int'(NumProducers) + 7 * int'(NUM_MEDIA)) begin
      fail($sformatf("%0d records kept and %0d counted as dropped, %0d logged and %0d lost at media",
                     received, drops_after - drops_before, 4 * NumProducers, 7 * NUM_MEDIA));
    end
    if (received == 0 || drops_after == drops_before) fail("overflow case kept or dropped nothing");
    apb_write(AddrIrqStatus, 32'hF);
  endtask

  // Corrected-error counting
  task automatic test_thresholds();
    err_rec_t    rec;
    bit          valid;
    int          stray;
    logic [31:0] data;
    $display("test thresholds: counts, crossing records, clears and saturation");
    drain_records(stray);
    apb_write(AddrCeClear, '1);
    apb_write(AddrIrqStatus, 32'h3F);
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) begin
      read_expect(AddrCeCount + 16'(4 * m), '0, "CE_COUNT after a clear");
      read_expect(AddrCeThreshold + 16'(4 * m), '0, "CE_THRESHOLD reset");
      apb_write(AddrCeThreshold + 16'(4 * m), 32'hFFFF_0000 | 32'(m + 3));
      read_expect(AddrCeThreshold + 16'(4 * m), 32'(m + 3), "CE_THRESHOLD");
    end

    // Count to the threshold
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) begin
      corrected_pulses(m, m + 2);
      repeat (3) @(posedge clk);
      read_expect(AddrCeCount + 16'(4 * m), 32'(m + 2), "CE_COUNT below the threshold");
      read_expect(AddrCorrected + 16'(4 * m), 32'(m + 2), "CORRECTED below the threshold");
      read_expect(AddrErrLevel, '0, "ERR_LEVEL below the threshold");
      read_expect(AddrCeCrossed, '0, "CE_CROSSED below the threshold");
      corrected_pulses(m, 1);
      repeat (8) @(posedge clk);
      read_expect(AddrCeCrossed, 32'(1 << m), "CE_CROSSED at the threshold");
      read_expect(AddrIrqStatus, 32'(1 << IrqCeThreshold) | 32'(IrqNonEmpty),
                  "IRQ_STATUS at the threshold");
      read_expect(AddrErrLevel, 32'h1, "ERR_LEVEL at the threshold");
      pop_record(rec, valid);
      if (!valid || rec.source != SRC_MEDIA || rec.kind != ERR_CORRECTED || rec.host != 0 ||
          rec.tag != 0 || rec.port != MediaW'(m) || rec.addr != 0) begin
        fail($sformatf("port %0d threshold record %p, valid %0d", m, rec, valid));
      end

      // Count without a record
      corrected_pulses(m, 2);
      repeat (8) @(posedge clk);
      read_expect(AddrCeCount + 16'(4 * m), 32'(m + 5), "CE_COUNT past the threshold");
      read_expect(AddrErrLevel, '0, "ERR_LEVEL past the threshold");
      apb_write(AddrCeClear, 32'(1 << m));
      read_expect(AddrCeCount + 16'(4 * m), '0, "CE_COUNT after its clear");
      read_expect(AddrCeCrossed, '0, "CE_CROSSED after its clear");
      apb_write(AddrIrqStatus, 32'h3F);
    end

    // Threshold zero
    apb_write(AddrCeThreshold, '0);
    corrected_pulses(0, 5);
    repeat (8) @(posedge clk);
    read_expect(AddrErrLevel, '0, "ERR_LEVEL with the threshold off");
    read_expect(AddrCeCount, 32'h5, "CE_COUNT with the threshold off");

    // Clear beside a corrected read
    apb_write(AddrCeThreshold, 32'h1);
    fork
      apb_write(AddrCeClear, 32'h1);
      begin
        @(negedge clk);
        wait (apb_psel && apb_penable);
        @(negedge clk);
        if (apb_psel && apb_penable) begin
          home_regs_corrected[0] = 1'b1;
          @(negedge clk);
          home_regs_corrected[0] = 1'b0;
        end else begin
          fail("missed the access cycle of the CE_CLEAR write");
        end
      end
    join
    repeat (8) @(posedge clk);
    read_expect(AddrCeCount, 32'h1, "CE_COUNT after a clear meeting a corrected read");
    read_expect(AddrCeCrossed, 32'h1, "CE_CROSSED after a clear meeting a corrected read");
    pop_record(rec, valid);
    if (!valid || rec.kind != ERR_CORRECTED || rec.port != 0) fail("no record for threshold 1");

    // Raise the threshold after a crossing
    apb_write(AddrCeClear, 32'h1);
    apb_write(AddrCeThreshold, 32'h2);
    corrected_pulses(0, 2);
    repeat (8) @(posedge clk);
    read_expect(AddrCeCrossed, 32'h1, "CE_CROSSED at the first threshold");
    pop_record(rec, valid);
    if (!valid || rec.kind != ERR_CORRECTED || rec.port != 0) fail("no record for threshold 2");
    apb_write(AddrCeThreshold, 32'h4);
    corrected_pulses(0, 2);
    repeat (8) @(posedge clk);
    read_expect(AddrCeCount, 32'h4, "CE_COUNT at the raised threshold");
    read_expect(AddrCeCrossed, 32'h1, "CE_CROSSED after the raised threshold");
    pop_record(rec, valid);
    if (!valid || rec.kind != ERR_CORRECTED || rec.port != 0) begin
      fail("no record for the raised threshold");
    end

    // Count saturation
    apb_write(AddrCeClear, 32'h1);
    apb_write(AddrCeThreshold, 32'hFFFF);
    apb_write(AddrIrqStatus, 32'h3F);
    corrected_pulses(0, 65534);
    repeat (8) @(posedge clk);
    read_expect(AddrCeCount, 32'hFFFE, "CE_COUNT one below saturation");
    read_expect(AddrErrLevel, '0, "ERR_LEVEL one below the top threshold");
    corrected_pulses(0, 3);
    repeat (8) @(posedge clk);
    read_expect(AddrCeCount, 32'hFFFF, "CE_COUNT saturated");
    read_expect(AddrErrLevel, 32'h1, "ERR_LEVEL at the top threshold");
    drain_records(stray);
    apb_write(AddrCeClear, '1);
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) apb_write(AddrCeThreshold + 16'(4 * m), '0);
    apb_read(AddrIrqStatus, data);
    apb_write(AddrIrqStatus, 32'h3F);
  endtask

  // Check the scrub reads of a run: spacing, lines in order, the same line at every home
  task automatic scrub_check_run(input int interval, input bit exact, input int first_line,
                                 input string what);
    int count;
    count = scrub_at[0].size();
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) begin
      if (scrub_at[m].size() != count) begin
        fail($sformatf("%s: home %0d got %0d scrub reads, home 0 got %0d", what, m,
                       scrub_at[m].size(), count));
        return;
      end
      /*verilator unroll_disable*/
      for (int i = 0; i < count; i++) begin
        int expected_line;
        expected_line = (first_line + i) % int'(ScrubLines);
        if (scrub_line_at[m][i] != expected_line) begin
          fail($sformatf("%s: home %0d scrub read %0d of line %0d, expected %0d", what, m, i,
                         scrub_line_at[m][i], expected_line));
          return;
        end
        if (i > 0) begin
          longint gap;
          gap = scrub_at[m][i] - scrub_at[m][i-1];
          if ((exact && gap != longint'(interval)) || gap < longint'(interval)) begin
            fail($sformatf("%s: home %0d scrub reads %0d and %0d are %0d cycles apart, interval %0d",
                           what, m, i - 1, i, gap, interval));
            return;
          end
        end
      end
    end
  endtask

  // Stop the scrub
  task automatic scrub_stop();
    apb_write(AddrScrubControl, 32'h0);
    poll(AddrScrubStatus, 32'h1, 32'h0, 2000, "scrub idle after stop");
  endtask

  task automatic test_scrub();
    logic [31:0] data;
    logic [31:0] progress;
    int          reads;
    $display("test scrub: interval, every line once per pass, stop, resume, restart, merge");
    if (!FEATURE_SCRUB) begin
      $display("  build without the scrub: the scrub window must be unmapped");
      apb_read(AddrScrubControl, data, 1'b1);
      apb_write(AddrScrubControl, 32'h1, 4'hF, 1'b1);
      apb_read(AddrScrubPasses, data, 1'b1);
      repeat (200) @(posedge clk);
      return;
    end
    wait_sanitize_idle(longint'(Lines) * 4 + 2000);
    read_expect(AddrScrubControl, '0, "SCRUB_CONTROL reset");
    read_expect(AddrScrubInterval, 32'h1000, "SCRUB_INTERVAL reset");
    read_expect(AddrScrubStatus, '0, "SCRUB_STATUS reset");
    read_expect(AddrScrubProgress, '0, "SCRUB_PROGRESS reset");
    read_expect(AddrScrubPasses, '0, "SCRUB_PASSES reset");
    apb_write(AddrScrubInterval, 32'hFFFF_FFFF);
    read_expect(AddrScrubInterval, 32'h00FF_FFFF, "SCRUB_INTERVAL writable bits");
    apb_write(AddrScrubControl, 32'hFFFF_FFFC);
    read_expect(AddrScrubControl, '0, "SCRUB_CONTROL after writing only reserved bits");

    // Programmed read spacing
    bg_ready_pct = 100;
    scrub_log_clear();
    apb_write(AddrScrubInterval, 32'd7);
    apb_write(AddrScrubControl, 32'h1);
    repeat (7 * 40) @(posedge clk);
    scrub_stop();
    scrub_check_run(7, 1'b1, 0, "interval 7");
    reads = scrub_at[0].size();
    if (reads < 30) fail($sformatf("only %0d scrub reads in 280 cycles at interval 7", reads));
    read_expect(AddrScrubProgress, 32'(reads), "SCRUB_PROGRESS after a stop");
    $display("  interval 7: %0d reads per home", reads);

    // Resume below the minimum
    scrub_log_clear();
    apb_write(AddrScrubInterval, 32'd0);
    apb_write(AddrScrubControl, 32'h1);
    repeat (60) @(posedge clk);
    scrub_stop();
    scrub_check_run(2, 1'b1, reads, "interval 0 counted as 2");
    apb_read(AddrScrubProgress, progress);
    if (progress != 32'(reads + scrub_at[0].size())) fail("SCRUB_PROGRESS after resuming");

    // Full pass with backpressure
    bg_ready_pct = 40;
    scrub_log_clear();
    apb_write(AddrIrqStatus, 32'h3F);
    apb_write(AddrScrubInterval, 32'd2);
    apb_write(AddrScrubControl, 32'h3);
    read_expect(AddrScrubControl, 32'h1, "SCRUB_CONTROL reads RESTART as 0");
    poll(AddrScrubPasses, '1, 32'h1, longint'(ScrubLines) * 20 + 1000, "one scrub pass");
    scrub_stop();
    read_expect(AddrIrqStatus, 32'(1 << IrqScrubWrap), "IRQ_STATUS after a pass");
    scrub_check_run(2, 1'b0, 0, "full pass");
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MEDIA; m++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < ScrubLines; l++) begin
        int expected;
        expected = (l < scrub_at[m].size() - int'(ScrubLines)) ? 2 : 1;
        if (scrub_visits[m][l] != expected) begin
          fail($sformatf("home %0d line %0d read %0d times in the pass, expected %0d", m, l,
                         scrub_visits[m][l], expected));
          break;
        end
      end
    end
    $display("  full pass of %0d lines per home in %0d reads", ScrubLines, scrub_at[0].size());
    apb_write(AddrIrqStatus, 32'h3F);

    // Scrub and zero writes share
    if (FEATURE_DC) begin
      int g;
      int zero_before;
      g = free_run(0, 2);
      if (g < 0) fail("no two FREE extents on home 0 for the zeroing case");
      bg_ready_pct = 50;
      scrub_log_clear();
      zero_before = int'(zero_writes);
      apb_write(AddrScrubControl, 32'h3);
      mb_check(CmdAddExtent, longint'(g), 2, 1, 1'b0);
      mb_check(CmdReleaseExtent, longint'(g), 2, 0, 1'b0);
      wait_sanitize_idle(longint'(Lines) * 8 + 4000);
      scrub_stop();
      if (int'(zero_writes) - zero_before != 2 * int'(Lines)) begin
        fail($sformatf("%0d zero writes beside the scrub, expected %0d",
                       int'(zero_writes) - zero_before, 2 * Lines));
      end
      if (scrub_at[0].size() < int'(Lines)) begin
        fail($sformatf("only %0d scrub reads while %0d lines were zeroed", scrub_at[0].size(),
                       2 * Lines));
      end
      scrub_check_run(2, 1'b0, 0, "beside zeroing");
      apb_write(AddrIrqStatus, 32'h3F);
    end
    bg_ready_pct = 80;
  endtask

  // Raise one interrupt source
  task automatic irq_raise(input int bit_index, output bit raised);
    logic [31:0] data;
    err_rec_t    unused_rec[$];
    int          unused_prod[$];
    raised = 1'b1;
    case (bit_index)
      0: mb_check(CmdNop, 0, 0, 0, 1'b0);
      1: begin
        if (!FEATURE_DC) begin
          raised = 1'b0;
        end else begin
          int g;
          g = free_run(NUM_MEDIA - 1, 1);
          if (g < 0) fail("no FREE extent for the sanitize-done source");
          mb_check(CmdAddExtent, longint'(g), 1, 1, 1'b0);
          mb_check(CmdReleaseExtent, longint'(g), 1, 0, 1'b0);
          apb_write(AddrIrqStatus, 32'(IrqMbDone));
          wait_sanitize_idle(longint'(Lines) * 4 + 2000);
        end
      end
      2: produce(NumProducers'(1), 32'd77, unused_rec, unused_prod);
      3: begin
        @(negedge clk);
        home_drop[NUM_MEDIA-1] = 1'b1;
        @(negedge clk);
        home_drop = '0;
      end
      4: begin
        if (!FEATURE_SCRUB) begin
          raised = 1'b0;
        end else begin
          bg_ready_pct = 100;
          apb_write(AddrScrubInterval, 32'd2);
          apb_write(AddrScrubControl, 32'h3);
          apb_read(AddrScrubPasses, data);
          poll(AddrScrubPasses, '1, data + 1, longint'(ScrubLines) * 4 + 1000, "scrub pass");
          scrub_stop();
          bg_ready_pct = 80;
        end
      end
      default: begin
        apb_write(AddrCeClear, 32'h1);
        apb_write(AddrCeThreshold, 32'h1);
        corrected_pulses(0, 1);
      end
    endcase
    repeat (8) @(posedge clk);
  endtask

  // Every interrupt source
  task automatic test_irq_sources();
    logic [31:0] data;
    bit          raised;
    int          stray;
    $display("test irq_sources: every IRQ_STATUS bit set, masked, enabled and cleared");
    drain_records(stray);
    apb_write(AddrIrqEnable, '0);
    apb_write(AddrIrqStatus, 32'h3F);
    read_expect(AddrIrqStatus, '0, "IRQ_STATUS before the sources");
    /*verilator unroll_disable*/
    for (int b = 0; b < IrqBits; b++) begin
      logic [31:0] mask;
      mask = 32'(1 << b);
      apb_write(AddrIrqEnable, 32'h3F & ~mask);
      irq_raise(b, raised);
      if (!raised) begin
        $display("  IRQ_STATUS bit %0d has no source in this build", b);
        read_expect(AddrIrqStatus, '0, "IRQ_STATUS without a source");
        continue;
      end

      // Drain the FIFO so that ERR_NONEMPTY can clear, the threshold source logs a record too
      if (b == 2 || b == IrqCeThreshold) begin
        read_expect(AddrIrqStatus, mask | 32'(IrqNonEmpty), "IRQ_STATUS with a record waiting");
        drain_records(stray);
        if (stray != 1) fail($sformatf("source %0d left %0d records, expected 1", b, stray));
        apb_write(AddrIrqStatus, 32'(IrqNonEmpty) & ~mask);
      end
      read_expect(AddrIrqStatus, mask, $sformatf("IRQ_STATUS after source %0d", b));
      repeat (2) @(posedge clk);
      if (irq !== 1'b0) fail($sformatf("irq high with source %0d masked", b));
      apb_write(AddrIrqEnable, mask);
      repeat (2) @(posedge clk);
      if (irq !== 1'b1) fail($sformatf("irq low with source %0d enabled", b));
      apb_write(AddrIrqStatus, 32'h3F & ~mask);
      read_expect(AddrIrqStatus, mask, $sformatf("IRQ_STATUS bit %0d after clearing others", b));
      apb_write(AddrIrqStatus, mask, 4'b1110);
      read_expect(AddrIrqStatus, mask, $sformatf("IRQ_STATUS bit %0d after a clear without its strobe", b));
      apb_write(AddrIrqStatus, mask);
      read_expect(AddrIrqStatus, '0, $sformatf("IRQ_STATUS bit %0d after its clear", b));
      repeat (2) @(posedge clk);
      if (irq !== 1'b0) fail($sformatf("irq high after source %0d was cleared", b));
      apb_write(AddrIrqEnable, '0);
    end
    apb_write(AddrCeThreshold, '0);
    apb_write(AddrCeClear, '1);
    apb_read(AddrIrqStatus, data);
  endtask

  // Drive one APB phase
  task automatic manual_phase(input bit psel, input bit penable, input bit write,
                              input logic [15:0] addr, input logic [31:0] wdata);
    manual_psel    = psel;
    manual_penable = penable;
    manual_pwrite  = write;
    manual_paddr   = addr;
    manual_pwdata  = wdata;
    manual_pstrb   = write ? 4'hF : 4'h0;
  endtask

  // Hold an access phase
  task automatic manual_wait_ready(input int expected_waits, input string what);
    int waits = 0;
    while (apb_pready !== 1'b1 && waits <= expected_waits) begin
      @(negedge clk);
      #1;
      waits++;
    end
    if (apb_pready !== 1'b1 || waits != expected_waits) begin
      fail($sformatf("%s: PREADY %0d after %0d wait states, expected %0d", what, apb_pready,
                     waits, expected_waits));
    end
  endtask

  // Reset for pin tests
  task automatic manual_reset_begin();
    rst_n = 1'b0;
    model_reset();
    /*verilator unroll_disable*/
    for (int h = 0; h < NUM_HOSTS; h++) begin
      /*verilator unroll_disable*/
      for (int d = 0; d < NUM_DECODERS; d++) shadow[h][d] = '{default: '0};
    end
  endtask

  task automatic test_apb_reset();
    $display("test apb_reset: a transfer across a reset and a transfer in the first cycle after it");
    apb_write(AddrScratch, 32'h0BAD_F00D);
    wait (!u_apb.busy);
    @(negedge clk);
    manual_apb = 1'b1;
    manual_phase(1'b0, 1'b0, 1'b0, '0, '0);

    // Write across a reset
    @(negedge clk);
    manual_phase(1'b1, 1'b0, 1'b1, AddrScratch, 32'h1234_5678);
    @(negedge clk);
    manual_phase(1'b1, 1'b1, 1'b1, AddrScratch, 32'h1234_5678);
    #1;
    manual_reset_begin();
    #1;
    if (apb_pready !== 1'b0) fail("PREADY high during reset");
    if (apb_pslverr !== 1'b0) fail("PSLVERR high during reset");
    repeat (3) begin
      @(negedge clk);
      if (apb_pready !== 1'b0) fail("PREADY high during reset");
    end
    rst_n = 1'b1;
    #1;
    manual_wait_ready(2, "write held over a reset");
    if (apb_pslverr !== 1'b0) fail("PSLVERR on the held write after reset");
    @(negedge clk);
    manual_phase(1'b0, 1'b0, 1'b0, '0, '0);

    // Setup in the first cycle
    @(negedge clk);
    manual_reset_begin();
    manual_phase(1'b1, 1'b0, 1'b0, AddrId, '0);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    manual_phase(1'b1, 1'b1, 1'b0, AddrId, '0);
    #1;
    manual_wait_ready(1, "ID read with its setup in the first cycle after reset");
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || apb_prdata !== 32'h4C50_4D43) begin
      fail($sformatf("ID read right after reset: ready %0d slverr %0d data %h", apb_pready,
                     apb_pslverr, apb_prdata));
    end
    @(negedge clk);
    manual_phase(1'b0, 1'b0, 1'b0, '0, '0);
    @(negedge clk);
    manual_apb = 1'b0;
    read_expect(AddrScratch, '0, "SCRATCH after a second reset");

    // Repeat the held write
    @(negedge clk);
    manual_apb = 1'b1;
    manual_reset_begin();
    manual_phase(1'b1, 1'b0, 1'b1, AddrScratch, 32'hCAFE_0001);
    repeat (2) @(negedge clk);
    manual_phase(1'b1, 1'b1, 1'b1, AddrScratch, 32'hCAFE_0001);
    #1;
    if (apb_pready !== 1'b0) fail("PREADY high during reset");
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    manual_wait_ready(2, "write with setup and access in reset");
    @(negedge clk);
    manual_phase(1'b0, 1'b0, 1'b0, '0, '0);
    @(negedge clk);
    manual_apb = 1'b0;
    read_expect(AddrScratch, 32'hCAFE_0001, "SCRATCH written by an access held over a reset");

    // Abandoned transfer
    fork
      begin
        logic [31:0] rdata;
        bit          slverr;
        bit          ok;
        u_apb.transfer(1'b1, AddrScratch, 32'h5555_AAAA, 4'hF, rdata, slverr, ok);
        if (ok) fail("the requester completed a write across a reset");
      end
      begin
        @(negedge clk);
        wait (apb_psel && apb_penable);
        #1;
        manual_reset_begin();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    read_expect(AddrScratch, '0, "SCRATCH after a write cut by reset");
    if (FEATURE_DC) wait_sanitize_idle(longint'(TableDepth) * longint'(Lines) + 4000);
  endtask
