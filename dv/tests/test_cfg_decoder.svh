// Decoder commit and lock

  // Try one commit
  task automatic cfgt_try_commit(input int h, input int d, input longint unsigned hpa_base,
                                 input longint unsigned size, input longint unsigned dpa_base,
                                 input ways_e ways, input gran_e gran,
                                 input int unsigned targets[MaxWays],
                                 input dec_status_e expected, input dec_status_e also,
                                 input string what);
    dec_status_e status;
    logic [31:0] value;
    cfgt_decoder(h, d, hpa_base, size, dpa_base, ways, gran, targets, 1'b0, status);
    tb_check(status == expected || status == also,
             $sformatf("commit %s: host %0d decoder %0d returned %s, expected %s", what, h, d,
                       status.name(), expected.name()));
    $display("[%0d] commit %s: %s", cycle, what, status.name());
    cfg_read(dec_reg(h, d, DecStatus), value);
    tb_check(value[DecStCommitted] == (status == DEC_ST_OK),
             $sformatf("commit %s: COMMITTED %0d after status %s", what, value[DecStCommitted],
                       status.name()));
  endtask

  // Write and read a window
  task automatic cfgt_window_traffic(input int h, input int d, input int unsigned lines,
                                     input string what);
    dec_info_t       di = dec_info[h][d];
    longint unsigned window_lines = di.size >> LineOffsetW;
    hpa_line_t       addrs[$];
    int              tags[$];
    int              tag;
    bit              ok;
    bit              poison;
    logic [DataW-1:0] data;

    // Pick the edge lines
    for (int unsigned i = 0; i < lines && i < window_lines; i++) begin
      addrs.push_back(hpa_line_t'((di.hpa_base >> LineOffsetW) + i * (di.gran >> LineOffsetW)
                                  % window_lines));
      addrs.push_back(hpa_line_t'((di.hpa_base >> LineOffsetW) + window_lines - 1 - i));
    end

    // Write then read every line
    foreach (addrs[i]) begin
      host_write(h, addrs[i], cfgt_pattern(d, addrs[i]), tag);
      tags.push_back(tag);
    end
    foreach (tags[i]) begin
      host_wait(h, tags[i], data, poison, ok);
      tb_check(ok && !poison, $sformatf("%s: write to hpa 0x%013h poison %0d", what,
                                        longint'(addrs[i]) << LineOffsetW, poison));
    end
    foreach (addrs[i]) begin
      cfgt_read_expect(h, addrs[i], cfgt_pattern(d, addrs[i]), 1'b0, what);
    end
    $display("[%0d] %s: %0d lines written and read", cycle, what, addrs.size());
  endtask

  // Give the decoder extents
  task automatic cfgt_add_for_decoder(input int h, input int d);
    dec_info_t   di = dec_info[h][d];
    int unsigned per_port = int'((di.size / di.ways) >> EXTENT_SHIFT);
    if (!FEATURE_DC) return;
    for (int unsigned i = 0; i < di.ways; i++) begin
      cfgt_add(di.targets[i] * MEDIA_EXTENTS + int'(di.dpa_base >> EXTENT_SHIFT), per_port,
               MaxHosts'(1) << h, 1'b0);
    end
  endtask

  task automatic test_cfg_decoder();
    longint unsigned e = EXTENT_BYTES;
    longint unsigned base0 = 64'h1_0000_0000;
    longint unsigned base1 = 64'h2_0000_0000;
    int unsigned     t[MaxWays];
    int unsigned     u[MaxWays];
    int              two = (NUM_MEDIA > 1) ? 2 : 1;
    ways_e           w2 = (NUM_MEDIA > 1) ? WAYS_2 : WAYS_1;
    dec_status_e     status;
    logic [31:0]     value;
    bit              slverr;

    // Pick the field-check decoder
    int              field = (NUM_DECODERS > 1) ? 1 : 0;

    bring_up();
    cfgt_targets(0, t);

    // Refuse every field check
    $display("[%0d] commit field checks", cycle);
    cfgt_try_commit(0, field, base0 + 256, e, 0, WAYS_1, GRAN_256B, t, DEC_ST_ALIGN, DEC_ST_ALIGN,
                    "base off the extent size");
    cfgt_try_commit(0, field, base0, e + e / 2, 0, WAYS_1, GRAN_256B, t, DEC_ST_ALIGN, DEC_ST_SIZE,
                    "size off the extent size");
    cfgt_try_commit(0, field, base0, e, e / 2, WAYS_1, GRAN_256B, t, DEC_ST_ALIGN, DEC_ST_ALIGN,
                    "DPA base off the extent size");
    cfgt_try_commit(0, field, base0, 0, 0, WAYS_1, GRAN_256B, t, DEC_ST_SIZE, DEC_ST_SIZE,
                    "size zero");
    if (NUM_MEDIA > 1) begin
      cfgt_try_commit(0, field, base0, 3 * e, 0, WAYS_2, GRAN_256B, t, DEC_ST_SIZE, DEC_ST_SIZE,
                      "size not a multiple of 2 ways");
    end
    cfgt_try_commit(0, field, base0, 2 * e, longint'(MEDIA_EXTENTS - 1) * e, WAYS_1, GRAN_256B, t,
                    DEC_ST_SIZE, DEC_ST_SIZE, "DPA range past the end of the port");
    cfgt_try_commit(0, field, base0, e, 0, ways_e'(4'd5), GRAN_256B, t, DEC_ST_WAYS, DEC_ST_WAYS,
                    "way code 5");
    cfgt_try_commit(0, field, base0, e, 0, ways_e'(4'd15), GRAN_256B, t, DEC_ST_WAYS, DEC_ST_WAYS,
                    "way code 15");
    cfgt_try_commit(0, field, base0, e, 0, WAYS_1, gran_e'(3'd7), t, DEC_ST_GRAN, DEC_ST_GRAN,
                    "granularity code 7");
    if (NUM_MEDIA < MaxMedia) begin
      u = t;
      u[0] = NUM_MEDIA;
      cfgt_try_commit(0, field, base0, e, 0, WAYS_1, GRAN_256B, u, DEC_ST_TARGET, DEC_ST_TARGET,
                      "target at NUM_MEDIA");
      u[0] = 0;
      for (int i = 1; i < MaxWays; i++) u[i] = MaxMedia - 1;
      cfgt_try_commit(0, field, base0, e, 0, WAYS_1, GRAN_256B, u, DEC_ST_OK, DEC_ST_OK,
                      "unused targets beyond NUM_MEDIA");
      cfgt_uncommit_expect(0, field, DEC_ST_OK, "unused targets beyond NUM_MEDIA");
    end
    u = t;
    u[1] = u[0];
    cfgt_try_commit(0, field, base0, 2 * e, 0, WAYS_2, GRAN_256B, u, DEC_ST_REPEAT, DEC_ST_REPEAT,
                    "port repeated in 2 ways");
    if (NUM_MEDIA > 1) begin
      u = t;
      u[2] = u[0];
      cfgt_try_commit(0, field, base0, 3 * e, 0, WAYS_3, GRAN_256B, u, DEC_ST_REPEAT,
                      DEC_ST_REPEAT, "port repeated in 3 ways");
      u = t;
      for (int i = 2; i < MaxWays; i++) u[i] = 0;
      cfgt_try_commit(0, field, base0, 2 * e, 0, WAYS_2, GRAN_256B, u, DEC_ST_OK, DEC_ST_OK,
                      "repeats only in unused positions");
      cfgt_uncommit_expect(0, field, DEC_ST_OK, "repeats only in unused positions");
    end

    // Commit decoder 0
    $display("[%0d] overlap checks", cycle);
    cfgt_try_commit(0, 0, base0, longint'(two) * 2 * e, 0, w2, GRAN_256B, t, DEC_ST_OK,
                    DEC_ST_OK, "decoder 0");
    if (NUM_DECODERS > 1) begin
      u = t;
      u[0] = (two + 0) % NUM_MEDIA;
      cfgt_try_commit(0, 1, base0 + e, e, 4 * e, WAYS_1, GRAN_256B, u, DEC_ST_OVERLAP_HPA,
                      DEC_ST_OVERLAP_HPA, "HPA inside decoder 0");
      cfgt_try_commit(0, 1, base0 - e, longint'(two) * 4 * e, 4 * e, WAYS_1, GRAN_256B, u,
                      DEC_ST_OVERLAP_HPA, DEC_ST_OVERLAP_HPA, "HPA around decoder 0");
      cfgt_try_commit(0, 1, base0 + longint'(two) * 2 * e, e, 4 * e, WAYS_1, GRAN_256B, u,
                      DEC_ST_OK, DEC_ST_OK, "HPA right after decoder 0");
      cfgt_uncommit_expect(0, 1, DEC_ST_OK, "HPA right after decoder 0");

      // Alias one media line
      u = t;
      u[0] = t[two - 1];
      cfgt_try_commit(0, 1, base1, e, e, WAYS_1, GRAN_256B, u, DEC_ST_OVERLAP_DPA,
                      DEC_ST_OVERLAP_DPA, "DPA inside decoder 0 on a shared port");
      cfgt_try_commit(0, 1, base1, e, 2 * e, WAYS_1, GRAN_256B, u, DEC_ST_OK, DEC_ST_OK,
                      "DPA right after decoder 0 on a shared port");
      cfgt_uncommit_expect(0, 1, DEC_ST_OK, "DPA right after decoder 0");
      if (NUM_MEDIA > 1) begin
        u = t;
        u[0] = t[1];
        u[1] = t[0];
        cfgt_try_commit(0, 1, base1, 2 * e, e, WAYS_2, GRAN_1K, u, DEC_ST_OVERLAP_DPA,
                        DEC_ST_OVERLAP_DPA, "same ports in swapped positions");
      end
      if (NUM_MEDIA > 2) begin
        u = t;
        u[0] = 2;
        cfgt_try_commit(0, 1, base1, e, 0, WAYS_1, GRAN_256B, u, DEC_ST_OK, DEC_ST_OK,
                        "same DPA on another port");
        cfgt_uncommit_expect(0, 1, DEC_ST_OK, "same DPA on another port");
      end
    end
    if (NUM_HOSTS > 1) begin
      cfgt_try_commit(1, 0, base0, longint'(two) * 2 * e, 0, w2, GRAN_256B, t, DEC_ST_OK,
                      DEC_ST_OK, "host 1 over the window of host 0");
      cfgt_uncommit_expect(1, 0, DEC_ST_OK, "host 1 over the window of host 0");
    end

    // Committed fields are read-only
    cfg_write(dec_reg(0, 0, DecHpaBaseLo), 32'h1234_5000);
    cfg_write(dec_reg(0, 0, DecWays), 32'h8);
    cfgt_expect_reg(dec_reg(0, 0, DecHpaBaseLo), base0[31:0], '1, "committed HPA_BASE_LO");
    cfgt_expect_reg(dec_reg(0, 0, DecHpaBaseHi), 32'(base0[51:32]), '1,
                    "committed HPA_BASE_HI");
    cfgt_expect_reg(dec_reg(0, 0, DecWays), 32'(w2), '1, "committed WAYS");

    // Walk the CONTROL actions
    $display("[%0d] commit and lock actions", cycle);
    cfg_decoder_control(0, 0, 1'b1, 1'b0, status);
    cfgt_expect_reg(dec_reg(0, 0, DecStatus), 32'h1, 32'h7, "COMMIT 1 LOCK 0 on committed");
    cfg_decoder_control(0, 0, 1'b1, 1'b1, status);
    tb_check(status == DEC_ST_OK, $sformatf("lock of a committed decoder returned %s",
                                            status.name()));
    cfgt_expect_reg(dec_reg(0, 0, DecStatus), 32'h3, 32'h7, "locked decoder 0");
    cfgt_expect_reg(dec_reg(0, 0, DecControl), 32'h3, '1, "CONTROL of locked decoder 0");
    cfgt_uncommit_expect(0, 0, DEC_ST_LOCKED, "locked decoder 0");
    cfgt_expect_reg(dec_reg(0, 0, DecStatus), 32'h3, 32'h7, "locked decoder 0 after uncommit");
    cfg_decoder_control(0, 0, 1'b1, 1'b0, status);
    cfgt_expect_reg(dec_reg(0, 0, DecStatus), 32'h3, 32'h7, "COMMIT 1 on locked decoder 0");
    if (NUM_DECODERS > 2) begin
      u = t;
      for (int i = 0; i < MaxWays; i++) u[i] = (t[i] + two) % NUM_MEDIA;
      cfgt_decoder(0, 2, base0 + 64'h4000_0000, e, 4 * e, WAYS_1, GRAN_256B, u, 1'b1, status);
      tb_check(status == DEC_ST_OK, $sformatf("commit with lock returned %s", status.name()));
      cfgt_expect_reg(dec_reg(0, 2, DecStatus), 32'h3, 32'h7, "decoder 2 committed and locked");
      cfgt_uncommit_expect(0, 2, DEC_ST_LOCKED, "decoder 2 locked at commit");
      cfg_decoder_control(0, 3, 1'b0, 1'b1, status);
      cfgt_expect_reg(dec_reg(0, 3, DecStatus), 32'h0, 32'h7, "COMMIT 0 on uncommitted");
    end

    // 3-way traffic to the top
    if (NUM_MEDIA > 2 && NUM_DECODERS > 4) begin
      $display("[%0d] 3-way traffic", cycle);
      cfgt_decoder_ok(0, 4, 64'h3_0000_0000, 3 * e, 6 * e, WAYS_3, GRAN_256B, t);
      cfgt_add_for_decoder(0, 4);
      cfgt_window_traffic(0, 4, 8, "3 ways at 256 B");
    end
    if (NUM_MEDIA > 5 && NUM_DECODERS > 5) begin
      $display("[%0d] 6-way traffic", cycle);
      u = t;
      for (int i = 0; i < MaxWays; i++) u[i] = (NUM_MEDIA - 1 - i) % NUM_MEDIA;
      cfgt_decoder_ok(0, 5, 64'h3_8000_0000, 6 * e, 7 * e, WAYS_6, GRAN_1K, u);
      cfgt_add_for_decoder(0, 5);
      cfgt_window_traffic(0, 5, 8, "6 ways at 1 KB");
    end
    if (NUM_MEDIA > 11 && NUM_DECODERS > 6) begin
      $display("[%0d] 12-way traffic", cycle);
      cfgt_decoder_ok(0, 6, 64'h4_0000_0000, 12 * e, 8 * e, WAYS_12, GRAN_16K, t);
      cfgt_add_for_decoder(0, 6);
      cfgt_window_traffic(0, 6, 4, "12 ways at 16 KB");
    end

    // Reset uncommits every decoder
    $display("[%0d] reset of decoders", cycle);
    reset_dut();
    bring_up();
    for (int d = 0; d < int'(NUM_DECODERS); d++) begin
      cfgt_expect_reg(dec_reg(0, d, DecStatus), '0, '1, $sformatf("decoder %0d after reset", d));
      cfgt_expect_reg(dec_reg(0, d, DecHpaSizeLo), '0, '1,
                      $sformatf("decoder %0d size after reset", d));
    end

    // CONTROL during an uncommit
    if (FEATURE_DC && NUM_DECODERS > 1) begin
      int unsigned ways = default_ways();
      $display("[%0d] CONTROL write during an uncommit", cycle);
      cfgt_decoder_ok(0, 0, base0, longint'(ways) * MEDIA_EXTENTS * e, 0, ways_code(ways),
                      GRAN_256B, t);
      cfg_write(dec_reg(0, 0, DecControl), 32'h0);
      cfg_write_status(dec_reg(0, 1, DecControl), 32'h1, slverr);
      tb_check(slverr, "CONTROL write while an uncommit of the host runs: no PSLVERR");
      cfg_read(dec_reg(0, 0, DecStatus), value);
      tb_check(value[DecStBusy], "uncommit over every extent of the ports was not BUSY");
      do begin
        cfg_read(dec_reg(0, 0, DecStatus), value);
      end while (value[DecStBusy]);
      tb_check(value[11:8] == DEC_ST_OK && !value[DecStCommitted],
               $sformatf("long uncommit ended with DEC_STATUS 0x%08h", value));
      cfgt_expect_reg(dec_reg(0, 1, DecStatus), '0, '1, "decoder 1 after a refused CONTROL");
      dec_info[0][0].valid = 1'b0;
    end
    $display("[%0d] cfg_decoder done", cycle);
  endtask
