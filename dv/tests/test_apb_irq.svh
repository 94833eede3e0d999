// Interrupt enable and clear

  // Wait for the irq line
  task automatic apb_irq_expect(input bit level, input string what);
    wait_cycles(3);
    tb_check(irq === level, $sformatf("%s: irq %b, expected %b", what, irq, level));
  endtask

  // Write with chosen strobes
  task automatic apb_write_strobed(input logic [15:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb);
    logic [31:0] unused;
    bit          slverr;
    bit          ok;
    model.expect_strobe(strb);
    env.apb(1'b1, addr, data, strb, unused, slverr, ok);
    tb_check(ok && !slverr, $sformatf("strobed write 0x%04h: ok %0d slverr %0d", addr, ok,
                                      slverr));
  endtask

  // Empty records, clear status
  task automatic apb_irq_quiet(input logic [31:0] all_bits);
    err_rec_t recs[$];
    cfg_drain_errors(recs);
    cfg_write(RegIrqEnable, 32'h0);
    cfg_write(RegIrqStatus, all_bits);
    qr_expect_reg(RegIrqStatus, 32'h0, all_bits, "IRQ_STATUS before the next source");
    apb_irq_expect(1'b0, "all sources quiet");
  endtask

  // Check one source: status without enable, enable of the other bits, its own enable,
  // a clear without its byte strobe, and its clear
  task automatic apb_irq_check(input int unsigned index, input logic [31:0] all_bits,
                               input string name, input bit sticky_until_empty);
    logic [31:0] bit_mask = 32'h1 << index;
    qr_expect_reg(RegIrqStatus, bit_mask, all_bits, {name, ": IRQ_STATUS after its event"});
    apb_irq_expect(1'b0, {name, ": status set, enable clear"});
    cfg_write(RegIrqEnable, all_bits & ~bit_mask);
    apb_irq_expect(1'b0, {name, ": status set, only the other enables set"});
    cfg_write(RegIrqEnable, bit_mask);
    apb_irq_expect(1'b1, {name, ": status and enable set"});
    apb_write_strobed(RegIrqStatus, bit_mask, 4'b1110);
    qr_expect_reg(RegIrqStatus, bit_mask, bit_mask, {name, ": clear without its byte strobe"});
    apb_irq_expect(1'b1, {name, ": after a clear without its byte strobe"});
    if (sticky_until_empty) begin
      cfg_write(RegIrqStatus, bit_mask);
      qr_expect_reg(RegIrqStatus, bit_mask, bit_mask, {name, ": clear while records wait"});
      apb_irq_expect(1'b1, {name, ": after a clear while records wait"});
      begin
        err_rec_t recs[$];
        cfg_drain_errors(recs);
      end
    end
    cfg_write(RegIrqStatus, bit_mask);
    qr_expect_reg(RegIrqStatus, 32'h0, bit_mask, {name, ": after its clear"});
    apb_irq_expect(1'b0, {name, ": after its clear"});
    cfg_write(RegIrqEnable, 32'h0);
    $display("[%0d] %s: enable, status and clear checked", cycle, name);
  endtask

  // Send decode misses
  task automatic apb_irq_misses(input int count);
    int               tags[$];
    int               tag;
    bit               ok;
    bit               poison;
    logic [DataW-1:0] data;
    for (int i = 0; i < count; i++) begin
      host_read(0, hpa_line_t'((64'h7_0000_0000 >> LineOffsetW) + i), META_NC, tag);
      tags.push_back(tag);
    end
    foreach (tags[i]) host_wait(0, tags[i], data, poison, ok);
    wait_cycles(20);
  endtask

  task automatic test_apb_irq();
    logic [31:0] all_bits = IrqAll;
    mb_rc_e      rc;

    u_watchdog.set_limit(200000);
    media_all(10, 30, 0, 1'b1);
    setup_default();
    apb_irq_quiet(all_bits);

    // Mailbox done
    cfg_mailbox(MB_NOP, 0, 0, 0, 0, rc);
    apb_irq_check(0, all_bits, "MB_DONE", 1'b0);

    // Sanitize done
    if (FEATURE_DC) begin
      int unsigned spare = NUM_HOSTS * default_extents();
      cfg_add_extent(spare, 1, 1, 1'b0, rc);
      tb_check(rc == MB_RC_OK, $sformatf("ADD_EXTENT returned %s", rc.name()));
      cfg_release_extent(spare, 1, rc);
      tb_check(rc == MB_RC_OK, $sformatf("RELEASE_EXTENT returned %s", rc.name()));
      cfg_wait_extent_free(spare);
      cfg_write(RegIrqStatus, 32'h1);
      apb_irq_check(1, all_bits, "SANITIZE_DONE", 1'b0);
    end else begin
      $display("[%0d] SANITIZE_DONE not checked: this build has no dynamic capacity", cycle);
    end
    apb_irq_quiet(all_bits);

    // Records waiting
    apb_irq_misses(2);
    apb_irq_check(2, all_bits, "ERR_NONEMPTY", 1'b1);
    apb_irq_quiet(all_bits);

    // Record dropped at full FIFO
    apb_irq_misses(40);
    begin
      err_rec_t recs[$];
      cfg_drain_errors(recs);
    end
    cfg_write(RegIrqStatus, 32'h4);
    apb_irq_check(3, all_bits, "ERR_DROP", 1'b0);
    apb_irq_quiet(all_bits);

    // Scrub pass wrap
    if (FEATURE_SCRUB) begin
      logic [31:0] passes;
      longint      start = cycle;
      qr_scrub_start(2);
      forever begin
        cfg_read(RegScrubPasses, passes);
        if (passes != 0 || cycle - start > 3 * qr_port_lines() + 2000) break;
        wait_cycles(100);
      end
      qr_scrub_stop();
      tb_check(passes != 0, "the scrub never finished a pass");
      apb_irq_check(4, all_bits, "SCRUB_WRAP", 1'b0);
    end else begin
      $display("[%0d] SCRUB_WRAP not checked: this build has no patrol scrub", cycle);
    end
    apb_irq_quiet(all_bits);

    // Corrected-error threshold
    begin
      hpa_line_t addr = line_at(0, 0, 0, 3);
      int        port;
      longint    line;
      qr_locate(0, addr, port, line);
      media_corrected(port, line, 1'b1);
      cfg_write(RegCeThreshold + 16'(4 * port), 32'd1);
      check_read(0, addr);
      media_corrected(port, line, 1'b0);
      wait_cycles(10);
      begin
        err_rec_t recs[$];
        cfg_drain_errors(recs);
      end
      cfg_write(RegIrqStatus, 32'h4);
      apb_irq_check(5, all_bits, "CE_THRESHOLD", 1'b0);
    end
    apb_irq_quiet(all_bits);
  endtask
