// Corrected-error threshold armed again

  task automatic test_ras_ce_rearm();
    int          port = 2;
    hpa_line_t   addr;
    int          seen_port;
    longint      line;
    logic [31:0] status;

    if (NUM_MEDIA <= 2) begin
      tb_fail("ras_ce_rearm needs media port 2");
      return;
    end
    media_all(10, 30, 0, 1'b1);
    setup_default();
    addr = line_at(0, 0, port, 40);
    qr_locate(0, addr, seen_port, line);
    tb_check(seen_port == port, $sformatf("line of position %0d is on port %0d", port,
                                          seen_port));
    shadow_full_write(0, addr, random_line());
    media_corrected(port, line, 1'b1);
    cfg_write(RegIrqStatus, IrqAll);

    // Cross the first threshold
    $display("[%0d] two corrected reads against a threshold of 2 on port %0d", cycle, port);
    cfg_write(RegCeThreshold + 16'(4 * port), 32'd2);
    ras_ce_reads(addr, 2);
    ras_ce_expect(port, 2, 1'b1, "first crossing");
    ras_ce_records(port, 1, "first crossing");
    cfg_read(RegIrqStatus, status);
    tb_check(status[5], "CE_THRESHOLD not set at the first crossing");
    cfg_write(RegIrqStatus, 32'h20);

    // Raise the threshold above the count
    $display("[%0d] threshold raised to 4 on port %0d", cycle, port);
    cfg_write(RegCeThreshold + 16'(4 * port), 32'd4);
    ras_ce_expect(port, 2, 1'b1, "threshold raised");
    ras_ce_records(port, 0, "threshold raised");
    ras_ce_reads(addr, 1);
    ras_ce_expect(port, 3, 1'b1, "one read below the new threshold");
    ras_ce_records(port, 0, "one read below the new threshold");
    cfg_read(RegIrqStatus, status);
    tb_check(!status[5], "CE_THRESHOLD set below the new threshold");

    // Cross the raised threshold
    ras_ce_reads(addr, 1);
    ras_ce_expect(port, 4, 1'b1, "second crossing");
    ras_ce_records(port, 1, "second crossing");
    cfg_read(RegIrqStatus, status);
    tb_check(status[5], "CE_THRESHOLD not set at the second crossing");
    cfg_write(RegIrqStatus, 32'h20);

    // Clear the count
    cfg_write(RegCeClear, 32'h1 << port);
    ras_ce_expect(port, 0, 1'b0, "after CE_CLEAR");
    media_corrected(port, line, 1'b0);
    $display("[%0d] ras_ce_rearm: two crossings on port %0d", cycle, port);
  endtask
