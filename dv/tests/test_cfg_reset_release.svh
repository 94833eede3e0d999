// Reset during a release

  task automatic test_cfg_reset_release();
    int                  h = 0;
    int unsigned         extents = 6;
    int unsigned         t[MaxWays];
    longint unsigned     e = EXTENT_BYTES;
    longint unsigned     base = 64'h1_0000_0000;
    hpa_line_t           first_line[$];
    longint unsigned     ar_before;
    logic [31:0]         value;
    extent_state_e       state;
    logic [MaxHosts-1:0] mask;
    bit                  shared;
    int unsigned         seen;

    if (!FEATURE_DC) begin
      tb_fail("cfg_reset_release needs FEATURE_DC");
      return;
    end
    bring_up();

    // Map and write six extents
    cfgt_targets(0, t);
    cfgt_decoder_ok(h, 0, base, extents * e, 0, WAYS_1, GRAN_256B, t);
    cfgt_add(0, extents, 1, 1'b0);
    for (int x = 0; x < int'(extents); x++) begin
      first_line.push_back(hpa_line_t'((base + x * e) >> LineOffsetW));
      cfgt_write_expect(h, first_line[x], cfgt_pattern(1, first_line[x]), 1'b0, "fill");
    end

    // Hold reads at slow media
    media_latency(0, 600, 600);
    ar_before = medias[0].ar_count;
    for (int x = 0; x < int'(extents); x++) begin
      int tag;
      host_read(h, first_line[x], META_NC, tag);
    end
    while (medias[0].ar_count < ar_before + extents) @(posedge clk);

    // Ring the release
    cfg_write(RegMbCommand, 32'(MB_RELEASE_EXTENT));
    cfg_write(RegMbArg0, 32'd0);
    cfg_write(RegMbArg1, 32'(extents));
    cfg_write(RegMbArg2, 32'd0);
    cfg_write(RegMbArg3, 32'd0);
    cfg_write(RegMbDoorbell, 32'h1);
    wait_cycles(100);
    cfg_read(RegMbStatus, value);
    tb_check(value[MbStatusBusy], "release of six extents done while five wait for their reads");
    $display("[%0d] reset with the release command busy, MB_STATUS 0x%08h", cycle, value);
    reset_dut();
    media_latency(0, 40, 40);

    // Zeroed, FREE and unmapped
    bring_up();
    for (int x = 0; x < int'(extents); x++) begin
      cfgt_extent_state(x, state, mask, shared);
      tb_check(state == EXT_FREE && mask == '0,
               $sformatf("extent %0d after reset is %s mask 0x%02h", x, state.name(), mask));
    end
    cfgt_expect_reg(RegMbStatus, 32'h0000_0002, 32'h0000_0003, "MB_STATUS after reset");

    // Map again and check
    cfgt_decoder_ok(h, 0, base, extents * e, 0, WAYS_1, GRAN_256B, t);
    cfgt_add(0, extents, 1, 1'b0);
    for (int x = 0; x < int'(extents); x++) begin
      cfgt_read_expect(h, first_line[x], '0, 1'b0, "first read after reset");
      cfgt_write_expect(h, first_line[x], cfgt_pattern(2, first_line[x]), 1'b0,
                        "write after reset");
      cfgt_read_expect(h, first_line[x], cfgt_pattern(2, first_line[x]), 1'b0,
                       "read after reset");
    end

    // Release runs to its end
    cfgt_release(0, extents);
    for (int x = 0; x < int'(extents); x++) begin
      cfgt_wait_free_ordered(x, seen);
      cfgt_read_expect(h, first_line[x], '0, 1'b1, "old owner after FREE");
    end
    $display("[%0d] cfg_reset_release done", cycle);
  endtask
