// Release with reads in flight

  task automatic test_cfg_release();
    int                  h = 0;
    int unsigned         t[MaxWays];
    longint unsigned     e = EXTENT_BYTES;
    longint unsigned     base = 64'h1_0000_0000;
    hpa_line_t           first_line = hpa_line_t'(base >> LineOffsetW);
    hpa_line_t           kept_line = hpa_line_t'((base + e) >> LineOffsetW);
    int                  early_tags[$];
    hpa_line_t           early_addrs[$];
    int                  late_tags[$];
    int                  write_tags[$];
    int                  tag;
    bit                  ok;
    bit                  poison;
    logic [DataW-1:0]    data;
    longint unsigned     ar_before;
    int unsigned         seen;
    extent_state_e       state;
    logic [MaxHosts-1:0] mask;
    bit                  shared;

    if (!FEATURE_DC) begin
      tb_fail("cfg_release needs FEATURE_DC");
      return;
    end
    bring_up();

    // Map and fill two extents
    cfgt_targets(0, t);
    cfgt_decoder_ok(h, 0, base, 2 * e, 0, WAYS_1, GRAN_256B, t);
    cfgt_add(0, 2, 1, 1'b0);
    for (int i = 0; i < 16; i++) begin
      cfgt_write_expect(h, first_line + hpa_line_t'(i), cfgt_pattern(1, first_line + i), 1'b0,
                        "fill");
    end
    cfgt_write_expect(h, kept_line, cfgt_pattern(1, kept_line), 1'b0, "fill kept extent");

    // Give host 0 half of the home, so that the home takes its 16 reads and
    // 4 writes before the release
    cfg_write(RegTrackerQuota, 32'(HOME_ENTRIES / 2));
    cfg_write(RegRbufQuota, 32'(READ_BUF_SLOTS / 2));

    // Slow the media so that reads are still in flight at the release
    media_latency(0, 400, 400);
    ar_before = medias[0].ar_count;
    for (int i = 0; i < 16; i++) begin
      host_read(h, first_line + hpa_line_t'(i), META_NC, tag);
      early_tags.push_back(tag);
      early_addrs.push_back(first_line + hpa_line_t'(i));
    end
    for (int i = 0; i < 4; i++) begin
      host_write(h, first_line + hpa_line_t'(32 + i), cfgt_pattern(2, first_line + 32 + i), tag);
      write_tags.push_back(tag);
    end
    while (medias[0].ar_count < ar_before + 16) @(posedge clk);
    $display("[%0d] 16 reads at media, releasing extent 0", cycle);

    // Release and send requests that must now be denied
    cfgt_release(0, 1);
    for (int i = 0; i < 8; i++) begin
      host_read(h, first_line + hpa_line_t'(64 + i), META_NC, tag);
      late_tags.push_back(tag);
    end
    cfgt_write_expect(h, first_line + 100, cfgt_pattern(3, first_line + 100), 1'b1,
                      "write after the release");
    cfgt_extent_state(0, state, mask, shared);
    tb_check(state == EXT_RELEASING, $sformatf("extent 0 is %s with reads in flight, not RELEASING",
                                               state.name()));

    // Check reads around the release
    foreach (early_tags[i]) begin
      host_wait(h, early_tags[i], data, poison, ok);
      tb_check(ok && !poison && data == cfgt_pattern(1, early_addrs[i]),
               $sformatf("read accepted before the release, hpa 0x%013h: poison %0d data %016h..",
                         longint'(early_addrs[i]) << LineOffsetW, poison, data[63:0]));
    end
    foreach (write_tags[i]) begin
      host_wait(h, write_tags[i], data, poison, ok);
      tb_check(ok && !poison, "write accepted before the release completed with poison");
    end
    foreach (late_tags[i]) begin
      host_wait(h, late_tags[i], data, poison, ok);
      tb_check(ok && poison && data == '0,
               $sformatf("read after the release: poison %0d data %016h..", poison, data[63:0]));
    end
    $display("[%0d] early reads served, late reads denied", cycle);

    // Wait for the released extent
    cfgt_read_expect(h, kept_line, cfgt_pattern(1, kept_line), 1'b0, "extent 1 after release");
    media_latency(0, 40, 40);
    cfgt_wait_free_ordered(0, seen);
    tb_check(seen[EXT_SANITIZING] || seen[EXT_RELEASING],
             "no RELEASING or SANITIZING state seen on the way to FREE");
    cfgt_read_expect(h, first_line, '0, 1'b1, "old owner after FREE");
    $display("[%0d] cfg_release done", cycle);
  endtask
