// Reset over stale DRAM data

  // Map into both hosts
  task automatic cfgt_stale_decoders(input int old_host, input int new_host,
                                     input longint unsigned dpa);
    int unsigned t[MaxWays];
    cfgt_targets(0, t);
    cfgt_decoder_ok(old_host, 0, 64'h1_0000_0000, EXTENT_BYTES, dpa, WAYS_1, GRAN_256B, t);
    if (new_host != old_host) begin
      cfgt_decoder_ok(new_host, 0, 64'h2_0000_0000, EXTENT_BYTES, dpa, WAYS_1, GRAN_4K, t);
    end
  endtask

  // Reset in one phase
  task automatic cfgt_stale_case(input int phase);
    int                  old_host = cfgt_host_a();
    int                  new_host = cfgt_host_b();
    int unsigned         index = MEDIA_EXTENTS - 1;
    longint unsigned     dpa = longint'(index) << EXTENT_SHIFT;
    longint unsigned     lines = EXTENT_BYTES >> LineOffsetW;
    hpa_line_t           old_line = hpa_line_t'(64'h1_0000_0000 >> LineOffsetW);
    hpa_line_t           new_line = hpa_line_t'(64'h2_0000_0000 >> LineOffsetW);
    longint unsigned     picks[$];
    string               name;
    int                  tag;
    longint unsigned     count_before;
    extent_state_e       state;
    logic [MaxHosts-1:0] mask;
    bit                  shared;
    mb_rc_e              rc;
    int unsigned         seen;

    name = (phase == 0) ? "ALLOCATED" : ((phase == 1) ? "RELEASING" : "SANITIZING");
    if (new_host == old_host) new_line = old_line;
    $display("[%0d] reset while extent %0d is %s", cycle, index, name);

    // Give and fill the extent
    cfgt_stale_decoders(old_host, new_host, dpa);
    cfgt_add(index, 1, MaxHosts'(1) << old_host, 1'b0);
    picks = '{0, 1, 7, 64, lines / 2, lines - 1};
    foreach (picks[i]) begin
      cfgt_write_expect(old_host, old_line + hpa_line_t'(picks[i]),
                        cfgt_pattern(5, old_line + picks[i]), 1'b0, "old owner fill");
    end

    // Bring the extent to phase
    if (phase == 1) begin
      media_latency(0, 600, 600);
      count_before = medias[0].ar_count;
      foreach (picks[i]) host_read(old_host, old_line + hpa_line_t'(picks[i]), META_NC, tag);
      while (medias[0].ar_count < count_before + picks.size()) @(posedge clk);
      cfgt_release(index, 1);
      cfgt_extent_state(index, state, mask, shared);
      tb_check(state == EXT_RELEASING, $sformatf("extent %0d is %s, not RELEASING", index,
                                                 state.name()));
    end else if (phase == 2) begin
      count_before = medias[0].w_count;
      cfgt_release(index, 1);
      while (medias[0].w_count < count_before + lines / 2) @(posedge clk);
      cfgt_extent_state(index, state, mask, shared);
      tb_check(state == EXT_SANITIZING, $sformatf("extent %0d is %s half way through zeroing",
                                                  index, state.name()));
    end

    // Reset, media kept
    reset_dut();
    media_latency(0, 40, 40);
    cfg_wait_ready();

    // ADD before zeroing has finished must fail
    cfg_add_extent(index, 1, MaxHosts'(1) << new_host, 1'b0, rc);
    tb_check(rc == MB_RC_BAD_STATE, $sformatf("ADD of extent %0d right after reset returned %s",
                                              index, rc.name()));
    cfgt_extent_state(index, state, mask, shared);
    tb_check(state == EXT_SANITIZING && mask == '0,
             $sformatf("extent %0d after reset is %s mask 0x%02h", index, state.name(), mask));

    // Zeros for the new owner
    cfgt_wait_free_ordered(index, seen);
    cfgt_stale_decoders(old_host, new_host, dpa);
    cfgt_add(index, 1, MaxHosts'(1) << new_host, 1'b0);
    foreach (picks[i]) begin
      cfgt_read_expect(new_host, new_line + hpa_line_t'(picks[i]), '0, 1'b0,
                       $sformatf("new owner after reset while %s", name));
    end
    if (new_host != old_host) begin
      cfgt_read_expect(old_host, old_line, '0, 1'b1, "old owner after reset");
    end

    // Hand the extent back
    cfgt_release(index, 1);
    cfgt_wait_free_ordered(index, seen);
    cfgt_uncommit_expect(old_host, 0, DEC_ST_OK, "old owner decoder");
    if (new_host != old_host) cfgt_uncommit_expect(new_host, 0, DEC_ST_OK, "new owner decoder");
  endtask

  task automatic test_cfg_reset_stale();
    if (!FEATURE_DC) begin
      tb_fail("cfg_reset_stale needs FEATURE_DC");
      return;
    end
    bring_up();
    for (int phase = 0; phase < 3; phase++) cfgt_stale_case(phase);
    $display("[%0d] cfg_reset_stale done", cycle);
  endtask
