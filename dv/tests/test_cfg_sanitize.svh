// Sanitize and extent reuse

  task automatic test_cfg_sanitize();
    int               old_host = cfgt_host_a();
    int               new_host = cfgt_host_b();
    int unsigned      t[MaxWays];
    longint unsigned  e = EXTENT_BYTES;
    int unsigned      port = NUM_MEDIA - 1;
    int unsigned      index = port * MEDIA_EXTENTS + 2;
    longint unsigned  dpa = 2 * e;
    longint unsigned  old_base = 64'h1_0000_0000;
    longint unsigned  new_base = 64'h5_0000_0000;
    longint unsigned  lines = e >> LineOffsetW;
    hpa_line_t        old_line = hpa_line_t'(old_base >> LineOffsetW);
    hpa_line_t        new_line = hpa_line_t'(new_base >> LineOffsetW);
    longint unsigned  picks[$];
    logic [31:0]      value;
    int unsigned      seen;
    bit               busy_seen;
    longint           start;
    logic [DataW-1:0] data;
    bit               poison;

    if (!FEATURE_DC) begin
      tb_fail("cfg_sanitize needs FEATURE_DC");
      return;
    end
    bring_up();

    // Give and fill one extent
    cfgt_targets(port, t);
    cfgt_decoder_ok(old_host, 0, old_base, e, dpa, WAYS_1, GRAN_256B, t);
    if (new_host != old_host) begin
      cfgt_decoder_ok(new_host, 0, new_base, e, dpa, WAYS_1, GRAN_16K, t);
    end else begin
      new_line = old_line;
    end
    cfgt_add(index, 1, MaxHosts'(1) << old_host, 1'b0);
    picks = '{0, 1, 2, 63, 64, lines / 2, lines - 2, lines - 1};
    foreach (picks[i]) begin
      cfgt_write_expect(old_host, old_line + hpa_line_t'(picks[i]),
                        cfgt_pattern(4, old_line + picks[i]), 1'b0, "old owner fill");
    end

    // Poison one line, so the zero write must clear it
    media_poison(port, (dpa >> LineOffsetW) + 5, MEDIA_POISON);
    host_read_wait(old_host, old_line + 5, META_NC, data, poison);
    tb_check(poison, "poisoned line before sanitize read without poison");

    // Release and watch the zeroing
    cfg_write(RegIrqStatus, 32'h2);
    cfgt_release(index, 1);
    busy_seen = 1'b0;
    start = cycle;
    forever begin
      cfg_read(RegStatus, value);
      if (value[StatusSanitizeBusy]) busy_seen = 1'b1;
      if (!value[StatusSanitizeBusy] && busy_seen) break;
      if (cycle - start > cfg_poll_limit) begin
        tb_fail("STATUS.SANITIZE_BUSY never cleared after a release");
        break;
      end
      wait_cycles(16);
    end
    tb_check(busy_seen, "STATUS.SANITIZE_BUSY never set after a release");
    cfgt_wait_free_ordered(index, seen);
    cfgt_expect_reg(RegIrqStatus, 32'h2, 32'h2, "SANITIZE_DONE after the extent became FREE");
    $display("[%0d] extent %0d FREE after zeroing", cycle, index);

    // Deny old, zeros for new
    cfgt_read_expect(old_host, old_line, '0, 1'b1, "old owner after FREE");
    cfgt_add(index, 1, MaxHosts'(1) << new_host, 1'b0);
    if (new_host != old_host) begin
      cfgt_read_expect(old_host, old_line, '0, 1'b1, "old owner after ADD to another host");
    end
    foreach (picks[i]) begin
      cfgt_read_expect(new_host, new_line + hpa_line_t'(picks[i]), '0, 1'b0,
                       "new owner after sanitize");
    end
    cfgt_read_expect(new_host, new_line + 5, '0, 1'b0, "poisoned line after sanitize");
    $display("[%0d] cfg_sanitize done", cycle);
  endtask
