// Uncommit over shared extents

  task automatic test_cfg_uncommit();
    int                  h = 0;
    int                  other = (NUM_HOSTS > 1) ? 1 : 0;
    int unsigned         t[MaxWays];
    int unsigned         ways = (NUM_MEDIA > 1) ? 2 : 1;
    longint unsigned     e = EXTENT_BYTES;
    longint unsigned     base = 64'h1_0000_0000;
    longint unsigned     dpa = 4 * e;
    int unsigned         shared_index[2];
    logic [MaxHosts-1:0] sharers = MaxHosts'(1) | (MaxHosts'(1) << other);
    hpa_line_t           line = hpa_line_t'(base >> LineOffsetW);
    extent_state_e       state;
    logic [MaxHosts-1:0] mask;
    bit                  shared;
    int unsigned         seen;

    if (!FEATURE_DC) begin
      tb_fail("cfg_uncommit needs FEATURE_DC");
      return;
    end
    bring_up();

    // Share one extent per port
    cfgt_targets(0, t);
    cfgt_decoder_ok(h, 0, base, longint'(ways) * e, dpa, ways_code(ways), GRAN_256B, t);
    for (int i = 0; i < int'(ways); i++) begin
      shared_index[i] = t[i] * MEDIA_EXTENTS + 4;
      cfgt_add(shared_index[i], 1, sharers, 1'b1);
    end
    cfgt_write_expect(h, line, cfgt_pattern(6, line), 1'b0, "shared line");

    // Refuse while ALLOCATED
    cfgt_uncommit_expect(h, 0, DEC_ST_SHARED_BUSY, "shared extents ALLOCATED");
    cfgt_expect_reg(dec_reg(h, 0, DecStatus), 32'h1, 32'h7, "decoder after a refused uncommit");
    cfgt_read_expect(h, line, cfgt_pattern(6, line), 1'b0, "read after a refused uncommit");

    // Refuse with one released
    if (ways > 1) begin
      cfgt_release(shared_index[1], 1);
      cfgt_uncommit_expect(h, 0, DEC_ST_SHARED_BUSY, "one shared extent ALLOCATED");
      cfgt_wait_free_ordered(shared_index[1], seen);
      cfgt_uncommit_expect(h, 0, DEC_ST_SHARED_BUSY, "one FREE, one ALLOCATED");
    end

    // Refuse while releasing
    cfgt_release(shared_index[0], 1);
    cfgt_extent_state(shared_index[0], state, mask, shared);
    tb_check(state inside {EXT_RELEASING, EXT_SANITIZING} && shared,
             $sformatf("released shared extent is %s shared %0d", state.name(), shared));
    cfgt_uncommit_expect(h, 0, DEC_ST_SHARED_BUSY, $sformatf("shared extent %s", state.name()));
    cfgt_wait_free_ordered(shared_index[0], seen);

    // Accept once FREE
    cfgt_uncommit_expect(h, 0, DEC_ST_OK, "shared extents FREE");
    cfgt_read_expect(h, line, '0, 1'b1, "read after the uncommit");

    // Accept over a private extent
    cfgt_decoder_ok(h, 1, base, e, 8 * e, WAYS_1, GRAN_256B, t);
    cfgt_add(t[0] * MEDIA_EXTENTS + 8, 1, 1, 1'b0);
    cfgt_uncommit_expect(h, 1, DEC_ST_OK, "private extent ALLOCATED");
    $display("[%0d] cfg_uncommit done", cycle);
  endtask
