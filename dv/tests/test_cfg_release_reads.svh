// Release with reads in flight

  // Transfers of media port 0 while watched: AW to extent 0 and every R beat
  bit     crr_watch;
  longint crr_zero_aws;
  longint crr_first_zero_aw;
  longint crr_r_beats;
  longint crr_last_r;

  always @(posedge clk) begin
    if (crr_watch && rst_n) begin
      if (media_awvalid[0] && media_awready[0] &&
          (longint'(media_awaddr[0]) >> EXTENT_SHIFT) == 0) begin
        if (crr_zero_aws == 0) crr_first_zero_aw = cycle;
        crr_zero_aws++;
      end
      if (media_rvalid[0] && media_rready[0]) begin
        crr_r_beats++;
        crr_last_r = cycle;
      end
    end
  end

  // Expect an extent state
  task automatic crr_expect_state(input extent_state_e expected, input string what);
    extent_state_e       state;
    logic [MaxHosts-1:0] mask;
    bit                  shared;
    cfgt_extent_state(0, state, mask, shared);
    tb_check(state == expected && mask == '0,
             $sformatf("%s: extent 0 is %s with mask 0x%02h, expected %s with mask 0", what,
                       state.name(), mask, expected.name()));
  endtask

  // Expect a denial and record
  task automatic crr_expect_denied(input int h, input opcode_e op, input hpa_line_t addr,
                                   input longint unsigned line, input string what);
    int               tag;
    bit               ok;
    bit               poison;
    logic [DataW-1:0] data;
    if (op == OP_RD) host_read(h, addr, META_NC, tag);
    else host_write(h, addr, cfgt_pattern(3, addr), tag);
    host_wait(h, tag, data, poison, ok);
    tb_check(ok && poison && (op != OP_RD || data == '0),
             $sformatf("%s: %s of hpa 0x%013h by host %0d not denied (poison %0d)", what,
                       (op == OP_RD) ? "read" : "write", longint'(addr) << LineOffsetW, h,
                       poison));
    cfgt_expect_record(SRC_HOME, ERR_DENIED, h, tag, 0, line << LineOffsetW, what);
  endtask

  task automatic test_cfg_release_reads();
    int              h_old = 0;
    int              h_new = 1;
    int unsigned     reads = 8;
    int unsigned     lines = int'(EXTENT_BYTES >> LineOffsetW);
    int unsigned     stride = lines / reads;
    int unsigned     t[MaxWays];
    longint unsigned base = 64'h1_0000_0000;
    hpa_line_t       first_line = hpa_line_t'(base >> LineOffsetW);
    int              tags[$];
    longint unsigned media_lines[$];
    longint unsigned ar_before;
    longint unsigned r_before;
    longint          held_from;
    hpa_line_t       addr;
    int              tag;
    bit              ok;
    bit              poison;
    logic [DataW-1:0] data;
    logic [31:0]     irq_status;
    int unsigned     seen;

    if (!FEATURE_DC || NUM_HOSTS < 2) begin
      tb_fail("cfg_release_reads needs FEATURE_DC and two hosts");
      return;
    end
    bring_up();

    // Give and fill extent 0
    cfgt_targets(0, t);
    cfgt_decoder_ok(h_old, 0, base, EXTENT_BYTES, 0, WAYS_1, GRAN_256B, t);
    cfgt_add(0, 1, MaxHosts'(1) << h_old, 1'b0);
    for (int i = 0; i < int'(reads); i++) media_lines.push_back(longint'(i * stride));
    foreach (media_lines[i]) begin
      addr = first_line + hpa_line_t'(media_lines[i]);
      cfgt_write_expect(h_old, addr, cfgt_pattern(1, addr), 1'b0, "fill");
    end
    cfg_write(RegIrqStatus, 32'h2);

    // Give the old owner half of the home, so that its requests after the
    // release are taken while its held reads keep their slots
    cfg_write(RegTrackerQuota + 16'(4 * h_old), 32'(HOME_ENTRIES / 2));
    cfg_write(RegRbufQuota + 16'(4 * h_old), 32'(READ_BUF_SLOTS / 2));

    // Hold R and read
    foreach (media_lines[i]) medias[0].hold_r[media_lines[i]] = 1'b1;
    ar_before = medias[0].ar_count;
    r_before = medias[0].r_count;
    foreach (media_lines[i]) begin
      host_read(h_old, first_line + hpa_line_t'(media_lines[i]), META_NC, tag);
      tags.push_back(tag);
    end
    for (int waited = 0; medias[0].ar_count < ar_before + reads; waited++) begin
      if (waited > 2000) begin
        tb_fail($sformatf("only %0d of %0d reads reached media", medias[0].ar_count - ar_before,
                          reads));
        return;
      end
      @(posedge clk);
    end
    held_from = cycle;
    crr_zero_aws = 0;
    crr_first_zero_aw = -1;
    crr_r_beats = 0;
    crr_last_r = -1;
    crr_watch = 1'b1;
    $display("[%0d] %0d reads of host %0d have AR at media and no R, releasing extent 0", cycle,
             reads, h_old);

    // Release with reads waiting
    cfgt_release(0, 1);
    tb_check(medias[0].r_count == r_before && crr_r_beats == 0,
             $sformatf("%0d R beats left media before the release completed",
                       medias[0].r_count - r_before));
    foreach (tags[i]) begin
      tb_check(!hosts[h_old].done[tags[i]],
               $sformatf("read of media line %0d completed while its R was held", media_lines[i]));
    end
    $display("[%0d] release completed with %0d reads still held", cycle, reads);

    // Deny the old owner
    crr_expect_state(EXT_RELEASING, "after the release");
    crr_expect_denied(h_old, OP_RD, first_line + hpa_line_t'(media_lines[0]), media_lines[0],
                      "read of a held line after the release");
    crr_expect_denied(h_old, OP_RD, first_line + 1, 1, "read of another line after the release");
    crr_expect_denied(h_old, OP_WR, first_line + hpa_line_t'(media_lines[1]), media_lines[1],
                      "write after the release");

    // Extent stays RELEASING
    wait_cycles(400);
    crr_expect_state(EXT_RELEASING, "with every read held");
    tb_check(crr_zero_aws == 0,
             $sformatf("%0d zero writes to extent 0 before the held reads had their R",
                       crr_zero_aws));
    cfg_read(RegIrqStatus, irq_status);
    tb_check(!irq_status[1], "SANITIZE_DONE set while the released extent still had reads held");
    $display("[%0d] extent RELEASING and not zeroed %0d cycles after the reads were held", cycle,
             cycle - held_from);

    // Release the R beats
    foreach (media_lines[i]) medias[0].hold_r.delete(media_lines[i]);
    foreach (tags[i]) begin
      addr = first_line + hpa_line_t'(media_lines[i]);
      host_wait(h_old, tags[i], data, poison, ok);
      tb_check(ok && !poison && data == cfgt_pattern(1, addr),
               $sformatf("read taken before the release, hpa 0x%013h: done %0d poison %0d data %016h..",
                         longint'(addr) << LineOffsetW, ok, poison, data[63:0]));
    end
    $display("[%0d] held reads served with their data", cycle);

    // Zeroing after the last R
    cfgt_wait_free_ordered(0, seen);
    tb_check(seen[EXT_SANITIZING], "extent 0 never seen SANITIZING on the way to FREE");
    tb_check(crr_r_beats == reads,
             $sformatf("%0d R beats at port 0 after the release, expected %0d", crr_r_beats,
                       reads));
    tb_check(crr_first_zero_aw > crr_last_r,
             $sformatf("first zero write in cycle %0d, not after the last held R in cycle %0d",
                       crr_first_zero_aw, crr_last_r));
    tb_check(crr_zero_aws == lines,
             $sformatf("%0d writes to extent 0 after the release, expected %0d zero writes",
                       crr_zero_aws, lines));
    cfg_read(RegIrqStatus, irq_status);
    tb_check(irq_status[1], "SANITIZE_DONE not set after extent 0 became FREE");
    crr_watch = 1'b0;
    $display("[%0d] extent 0 FREE, zero writes from cycle %0d after the last R in cycle %0d",
             cycle, crr_first_zero_aw, crr_last_r);

    // New owner reads zeros
    cfgt_decoder_ok(h_new, 0, base, EXTENT_BYTES, 0, WAYS_1, GRAN_256B, t);
    cfgt_add(0, 1, MaxHosts'(1) << h_new, 1'b0);
    foreach (media_lines[i]) begin
      cfgt_read_expect(h_new, first_line + hpa_line_t'(media_lines[i]), '0, 1'b0,
                       "new owner after zeroing");
    end
    cfgt_read_expect(h_new, first_line + 1, '0, 1'b0, "new owner after zeroing");
    crr_expect_denied(h_old, OP_RD, first_line + hpa_line_t'(media_lines[2]), media_lines[2],
                      "old owner after the new ADD");
    $display("[%0d] cfg_release_reads done", cycle);
  endtask
