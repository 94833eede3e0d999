// Default build during zeroing

// Count records by type
task automatic default_build_tally(inout int unsigned seen[err_type_e], inout int unsigned drops);
  err_rec_t    recs[$];
  logic [31:0] dropped;
  wait_cycles(50);
  cfg_drain_errors(recs);
  cfg_read(RegErrDrops, dropped);
  drops = dropped;
  foreach (recs[i]) begin
    if (!seen.exists(recs[i].kind)) seen[recs[i].kind] = 0;
    seen[recs[i].kind]++;
    tb_check(recs[i].kind inside {ERR_DENIED, ERR_DECODE_MISS},
             $sformatf("unexpected error record %s", recs[i].kind.name()));
    tb_check(int'(recs[i].host) < int'(NUM_HOSTS),
             $sformatf("error record names host %0d", recs[i].host));
  end
endtask

task automatic test_default_build();
  int unsigned     zero_lines = 256;
  int unsigned     expect_denied = 0;
  int unsigned     expect_miss = 0;
  int unsigned     seen[err_type_e];
  int unsigned     targets[MaxWays];
  longint unsigned window = longint'(NUM_MEDIA) << EXTENT_SHIFT;
  longint unsigned miss_base = 64'h8_0000_0000_0000;
  longint unsigned aw_start[MaxMedia];
  longint unsigned w_start[MaxMedia];
  int unsigned     drops;
  dec_status_e     status;
  extent_state_e   state;
  logic [MaxHosts-1:0] mask;
  bit              shared;
  bit              wuser_seen;
  bit              stop_watch;

  // The test ends with the zeroing still running, because it takes millions of cycles
  zeroing_open = 1'b1;
  for (int m = 0; m < int'(NUM_MEDIA); m++) begin
    aw_start[m] = medias[m].aw_count;
    w_start[m] = medias[m].w_count;
  end

  // Watch every write for WUSER
  fork
    forever begin
      @(posedge clk);
      if (stop_watch) break;
      for (int m = 0; m < int'(NUM_MEDIA); m++) begin
        if (rst_n && media_wvalid[m] && media_wready[m] && media_wuser[m]) wuser_seen = 1'b1;
      end
    end
  join_none

  // Check the build registers
  cfg_wait_ready();
  $display("[%0d] ready, %0d extents of %0d MB per port", cycle, MEDIA_EXTENTS,
           (64'd1 << EXTENT_SHIFT) >> 20);
  cfgt_expect_reg(RegBuildSize, {8'(EXTENT_SHIFT), 8'(NUM_DECODERS), 8'(NUM_MEDIA),
                                 8'(NUM_HOSTS)}, '1, "BUILD_SIZE");
  cfgt_expect_reg(RegBuildTable, {16'(TRACKER_ENTRIES), 16'(MEDIA_EXTENTS)}, '1,
                  "BUILD_TABLE");
  cfgt_expect_reg(RegBuildFeatures, {20'h0, 4'(MEDIA_ID_WIDTH), 4'h0, FEATURE_QOS_REG,
                                     FEATURE_SCRUB, FEATURE_DC, FEATURE_SF}, '1,
                  "BUILD_FEATURES");
  cfgt_expect_reg(RegBuildSf, 32'(SF_ENTRIES), '1, "BUILD_SF");
  cfgt_expect_reg(RegStatus, 32'h3, '1, "STATUS with zeroing under way");

  // Check that every extent is still being zeroed and cannot be added
  for (int m = 0; m < int'(NUM_MEDIA); m++) begin
    int unsigned firsts[2] = '{m * MEDIA_EXTENTS, (m + 1) * MEDIA_EXTENTS - 1};
    foreach (firsts[i]) begin
      cfgt_extent_state(firsts[i], state, mask, shared);
      tb_check(state == EXT_SANITIZING && mask == '0 && !shared,
               $sformatf("extent %0d after reset: %s mask 0x%02h shared %0d", firsts[i],
                         state.name(), mask, shared));
    end
  end
  cfgt_mailbox_expect(MB_ADD_EXTENT, 0, 1, 1, 0, MB_RC_BAD_STATE, "ADD_EXTENT of extent 0");
  cfgt_mailbox_expect(MB_ADD_EXTENT, NUM_MEDIA * MEDIA_EXTENTS - 1, 1, 1, 0, MB_RC_BAD_STATE,
                      "ADD_EXTENT of the last extent");

  // Commit the decoders
  cfgt_targets(0, targets);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    cfgt_decoder_ok(h, 0, 64'h4_0000_0000, window, longint'(h) << EXTENT_SHIFT,
                    ways_code(NUM_MEDIA), gran_code(256), targets);
  end
  if (NUM_MEDIA >= 3) begin
    cfgt_targets(NUM_MEDIA - 3, targets);
    cfgt_decoder_ok(0, NUM_DECODERS - 1, 64'h10_0000_0000, 3 * (64'd1 << EXTENT_SHIFT),
                    longint'(MEDIA_EXTENTS - 1) << EXTENT_SHIFT, WAYS_3, gran_code(4096),
                    targets);
  end

  // Refused at 256 MB extents
  cfgt_targets(0, targets);
  cfgt_decoder(0, 1, 64'h20_0000_0000 + 64'h4000, 64'd1 << EXTENT_SHIFT, '0, WAYS_1,
               gran_code(256), targets, 1'b0, status);
  tb_check(status == DEC_ST_ALIGN, $sformatf("HPA base off the extent size: %s", status.name()));
  cfgt_decoder(0, 1, 64'h20_0000_0000, 64'd1 << EXTENT_SHIFT,
               longint'(MEDIA_EXTENTS) << EXTENT_SHIFT, WAYS_1, gran_code(256), targets, 1'b0,
               status);
  tb_check(status == DEC_ST_SIZE, $sformatf("DPA range past the port: %s", status.name()));
  $display("[%0d] decoders committed", cycle);

  // Denied sanitizing extents
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int i = 0; i < 2 * int'(NUM_MEDIA); i++) begin
      hpa_line_t        addr = line_at(h, 0, i % NUM_MEDIA, $urandom_range(0, 4095));
      logic [DataW-1:0] data;
      bit               poison;
      if (i % 2 == 0) begin
        host_read_wait(h, addr, META_NC, data, poison);
        tb_check(poison && data === '0, $sformatf("host %0d: read of a sanitizing extent: poison %0d",
                                                  h, poison));
      end else begin
        host_write_wait(h, addr, random_line(), poison);
        tb_check(poison, $sformatf("host %0d: write to a sanitizing extent not poisoned", h));
      end
      expect_denied++;
    end
    default_build_tally(seen, drops);
  end
  if (NUM_MEDIA >= 3) begin
    for (int pos = 0; pos < 3; pos++) begin
      logic [DataW-1:0] data;
      bit               poison;
      host_read_wait(0, line_at(0, NUM_DECODERS - 1, pos, $urandom_range(0, 4095)), META_NC,
                     data, poison);
      tb_check(poison && data === '0, "3-way read of a sanitizing extent not denied");
      expect_denied++;
    end
  end

  // Decode misses
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    longint unsigned misses[2] = '{miss_base, 64'h4_0000_0000 + window};
    foreach (misses[i]) begin
      logic [DataW-1:0] data;
      bit               poison;
      hpa_line_t        addr = hpa_line_t'((misses[i] >> LineOffsetW) + $urandom_range(0, 255));
      host_read_wait(h, addr, META_NC, data, poison);
      tb_check(poison && data === '0, $sformatf("host %0d: decode miss read not poisoned", h));
      host_write_wait(h, addr, random_line(), poison);
      tb_check(poison, $sformatf("host %0d: decode miss write not poisoned", h));
      expect_miss += 2;
    end
    default_build_tally(seen, drops);
  end
  $display("[%0d] %0d denied and %0d decode-miss requests answered", cycle, expect_denied,
           expect_miss);

  // Check records by type
  default_build_tally(seen, drops);
  foreach (seen[k]) $display("[%0d] error records of type %s: %0d", cycle, k.name(), seen[k]);
  $display("[%0d] error records dropped: %0d", cycle, drops);
  tb_check((seen.exists(ERR_DENIED) ? seen[ERR_DENIED] : 0) + drops >= expect_denied &&
           (seen.exists(ERR_DENIED) ? seen[ERR_DENIED] : 0) <= expect_denied &&
           (seen.exists(ERR_DECODE_MISS) ? seen[ERR_DECODE_MISS] : 0) + drops >= expect_miss &&
           (seen.exists(ERR_DECODE_MISS) ? seen[ERR_DECODE_MISS] : 0) <= expect_miss,
           $sformatf("records for %0d denied and %0d decode-miss requests: %0d denied, %0d miss, %0d dropped",
                     expect_denied, expect_miss,
                     seen.exists(ERR_DENIED) ? seen[ERR_DENIED] : 0,
                     seen.exists(ERR_DECODE_MISS) ? seen[ERR_DECODE_MISS] : 0, drops));

  // Wait for zero writes
  for (int waited = 0; waited < 20000; waited += 16) begin
    bit short = 1'b0;
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      if (medias[m].w_count - w_start[m] < zero_lines) short = 1'b1;
    end
    if (!short) break;
    wait_cycles(16);
  end
  stop_watch = 1'b1;

  // Hold the write channels so that every AW has met its W in the model
  for (int m = 0; m < int'(NUM_MEDIA); m++) medias[m].freeze_aw = 1'b1;
  wait_cycles(8);

  // Check that each home zeroes one extent, a line once each, and writes nothing else
  for (int m = 0; m < int'(NUM_MEDIA); m++) begin
    int unsigned     extents_touched = 0;
    int unsigned     lines_zeroed = 0;
    longint unsigned writes = medias[m].aw_count - aw_start[m];
    if (medias[m].w_count - w_start[m] < writes) writes = medias[m].w_count - w_start[m];
    for (int e = m * MEDIA_EXTENTS; e < (m + 1) * MEDIA_EXTENTS; e++) begin
      if (model.extents[e].zeroed.size() != 0) begin
        extents_touched++;
        lines_zeroed += model.extents[e].zeroed.size();
      end
    end
    $display("[%0d] media %0d: %0d AW, %0d W, %0d lines zeroed in %0d extents", cycle, m,
             medias[m].aw_count - aw_start[m], medias[m].w_count - w_start[m], lines_zeroed,
             extents_touched);
    tb_check(medias[m].w_count - w_start[m] >= zero_lines,
             $sformatf("media %0d: %0d writes, fewer than %0d zero writes", m,
                       medias[m].w_count - w_start[m], zero_lines));
    tb_check(extents_touched == 1, $sformatf("media %0d: zero writes in %0d extents", m,
                                             extents_touched));
    tb_check(lines_zeroed == writes, $sformatf("media %0d: %0d writes zeroed %0d lines", m,
                                               writes, lines_zeroed));
    tb_check(medias[m].ar_count == 0, $sformatf("media %0d: %0d reads", m, medias[m].ar_count));
  end
  tb_check(model.count_zero_writes == model.count_media_writes,
           $sformatf("%0d media writes, %0d of them zero writes", model.count_media_writes,
                     model.count_zero_writes));
  tb_check(!wuser_seen, "WUSER set on a zero write");
  for (int m = 0; m < int'(NUM_MEDIA); m++) medias[m].freeze_aw = 1'b0;
  cfgt_expect_reg(RegStatus, 32'h3, '1, "STATUS at the end");
endtask
