// Error-record order and drops

  // Pop and compare one record
  task automatic cfgt_expect_record(input err_source_e source, input err_type_e kind,
                                    input int host, input int tag, input int port,
                                    input longint unsigned addr, input string what);
    err_rec_t rec;
    bit       valid;
    cfg_pop_error(rec, valid);
    tb_check(valid && rec.source == source && rec.kind == kind && rec.host == HostW'(host) &&
             rec.tag == TagW'(tag) && (port < 0 || rec.port == MediaW'(port)) &&
             rec.addr == HpaW'(addr),
             $sformatf("%s: record valid %0d source %0d type %0d host %0d tag 0x%03h port %0d addr 0x%013h, expected source %0d type %0d host %0d tag 0x%03h port %0d addr 0x%013h",
                       what, valid, rec.source, rec.kind, rec.host, rec.tag, rec.port, rec.addr,
                       source, kind, host, tag, port, addr));
  endtask

  // Send decode misses
  task automatic cfgt_decode_misses(input int h, input hpa_line_t first, input int count,
                                    output int tags[$]);
    int               tag;
    bit               ok;
    bit               poison;
    logic [DataW-1:0] data;
    tags.delete();
    for (int i = 0; i < count; i++) begin
      host_read(h, first + hpa_line_t'(i), META_NC, tag);
      tags.push_back(tag);
    end
    foreach (tags[i]) begin
      host_wait(h, tags[i], data, poison, ok);
      tb_check(ok && poison && data == '0, "decode miss answered without poison and zero data");
    end
  endtask

  task automatic test_cfg_errors();
    hpa_line_t        miss_line = hpa_line_t'(64'h7_0000_0000 >> LineOffsetW);
    int               tags[$];
    int               tags_b[$];
    int unsigned      t[MaxWays];
    int unsigned      u[MaxWays];
    int               rounds = 8;
    int               coincident = 0;
    int               other = (NUM_HOSTS > 1) ? 1 : 0;
    int               port_b = (NUM_MEDIA > 1) ? 1 : 0;
    longint unsigned  base_a = 64'h1_0000_0000;
    longint unsigned  base_b = 64'h2_0000_0000;
    bit               ok;
    bit               poison;
    logic [DataW-1:0] data;
    int               tag;
    logic [31:0]      drops;

    bring_up();

    // Keep one producer's order
    $display("[%0d] record order of one producer", cycle);
    cfgt_decode_misses(0, miss_line, 10, tags);
    cfgt_expect_reg(RegErrLevel, 10, '1, "ERR_LEVEL after 10 decode misses");
    cfgt_expect_reg(RegIrqStatus, 32'h4, 32'hC, "IRQ_STATUS with records waiting");
    cfg_write(RegIrqStatus, 32'h4);
    cfgt_expect_reg(RegIrqStatus, 32'h4, 32'h4, "ERR_NONEMPTY cleared while records wait");
    foreach (tags[i]) begin
      cfgt_expect_record(SRC_DECODE, ERR_DECODE_MISS, 0, tags[i], -1,
                         (longint'(miss_line) + i) << LineOffsetW,
                         $sformatf("decode miss %0d", i));
    end
    cfgt_expect_reg(RegErrLevel, 0, '1, "ERR_LEVEL after popping every record");
    cfgt_expect_reg(RegErrRecord0, 0, '1, "ERR_RECORD0 with the FIFO empty");
    cfg_write(RegIrqStatus, 32'h4);
    cfgt_expect_reg(RegIrqStatus, 32'h0, 32'hC, "IRQ_STATUS after the FIFO drained");

    // Overfill the FIFO
    $display("[%0d] drops at a full FIFO", cycle);
    cfgt_decode_misses(0, miss_line + 100, 40, tags);
    cfgt_expect_reg(RegErrLevel, 32, '1, "ERR_LEVEL after 40 decode misses");
    cfgt_expect_reg(RegErrDrops, 8, '1, "ERR_DROPS after 40 decode misses");
    cfgt_expect_reg(RegIrqStatus, 32'hC, 32'hC, "IRQ_STATUS after drops");
    for (int i = 0; i < 32; i++) begin
      cfgt_expect_record(SRC_DECODE, ERR_DECODE_MISS, 0, tags[i], -1,
                         (longint'(miss_line) + 100 + i) << LineOffsetW,
                         $sformatf("kept decode miss %0d", i));
    end
    cfgt_expect_reg(RegErrLevel, 0, '1, "ERR_LEVEL after popping a full FIFO");
    cfg_write(RegIrqStatus, 32'hC);
    cfgt_expect_reg(RegIrqStatus, 32'h0, 32'hC, "IRQ_STATUS after clearing the error bits");

    // Map private extents
    cfgt_targets(0, t);
    cfgt_targets(port_b, u);
    cfgt_decoder_ok(0, 0, base_a, EXTENT_BYTES, 0, WAYS_1, GRAN_256B, t);
    if (other != 0) cfgt_decoder_ok(other, 0, base_b, EXTENT_BYTES, 0, WAYS_1, GRAN_256B, u);
    if (FEATURE_DC) begin
      cfgt_add(0, 1, 1, 1'b0);
      if (other != 0) cfgt_add(port_b * MEDIA_EXTENTS, 1, MaxHosts'(1) << other, 1'b0);
    end

    // Poison two ports at once
    if (other != 0 && port_b != 0) begin
      $display("[%0d] poison on two ports in one cycle", cycle);
      media_latency(0, 40, 40);
      media_latency(port_b, 40, 40);
      media_stall(0, 0, 0, 0, 0, 0);
      media_stall(port_b, 0, 0, 0, 0, 0);
      for (int i = 0; i < rounds; i++) begin
        media_poison(0, 16 + i, MEDIA_POISON);
        media_poison(port_b, 16 + i, MEDIA_POISON);
      end
      cfg_read(RegErrDrops, drops);
      wait_cycles(4);
      tags.delete();
      for (int i = 0; i < rounds; i++) begin
        int tag_a;
        int tag_b;
        @(posedge clk);
        host_read(0, hpa_line_t'((base_a >> LineOffsetW) + 16 + i), META_NC, tag_a);
        host_read(other, hpa_line_t'((base_b >> LineOffsetW) + 16 + i), META_NC, tag_b);
        tags.push_back(tag_a);
        tags_b.push_back(tag_b);
        host_wait(0, tag_a, data, poison, ok);
        tb_check(ok && poison, "read of a poisoned line on port 0 without poison");
        host_wait(other, tag_b, data, poison, ok);
        tb_check(ok && poison, "read of a poisoned line on the second port without poison");
        if (hosts[0].rsp_cycle[tag_a] == hosts[other].rsp_cycle[tag_b]) coincident++;
        wait_cycles(8);
      end
      $display("[%0d] %0d of %0d rounds answered both hosts in one cycle", cycle, coincident,
               rounds);
      tb_check(coincident > 0, "no round returned poison on two ports in one cycle");
      cfgt_expect_reg(RegErrLevel, 2 * rounds, '1, "ERR_LEVEL after paired poison");
      cfgt_expect_reg(RegErrDrops, drops, '1, "ERR_DROPS after paired poison");

      // Check both records
      for (int i = 0; i < 2 * rounds; i++) begin
        err_rec_t rec;
        bit       valid;
        int       found = -1;
        cfg_pop_error(rec, valid);
        for (int r = 0; r < rounds; r++) begin
          if (rec.host == 0 && rec.tag == TagW'(tags[r]) && rec.port == 0 &&
              rec.addr == HpaW'((16 + r) * 64)) found = r;
          if (rec.host == HostW'(other) && rec.tag == TagW'(tags_b[r]) &&
              rec.port == MediaW'(port_b) && rec.addr == HpaW'((16 + r) * 64)) found = r;
        end
        tb_check(valid && rec.source == SRC_MEDIA && rec.kind == ERR_MEDIA_POISON && found >= 0,
                 $sformatf("poison record %0d: source %0d type %0d host %0d tag 0x%03h port %0d addr 0x%0h",
                           i, rec.source, rec.kind, rec.host, rec.tag, rec.port, rec.addr));
      end
      for (int i = 0; i < rounds; i++) begin
        media_poison(0, 16 + i, MEDIA_OK);
        media_poison(port_b, 16 + i, MEDIA_OK);
      end
    end else begin
      tb_fail("cfg_errors needs two hosts and two media ports for simultaneous records");
    end

    // Log a firewall denial
    if (FEATURE_DC) begin
      $display("[%0d] firewall denial record", cycle);
      cfgt_decoder_ok(0, 1, base_a + EXTENT_BYTES, EXTENT_BYTES, EXTENT_BYTES, WAYS_1,
                      GRAN_256B, t);
      host_read(0, hpa_line_t'((base_a + EXTENT_BYTES) >> LineOffsetW) + 3, META_NC, tag);
      host_wait(0, tag, data, poison, ok);
      tb_check(ok && poison && data == '0, "read of an unowned extent not denied");
      cfgt_expect_record(SRC_HOME, ERR_DENIED, 0, tag, 0, EXTENT_BYTES + 3 * 64,
                         "firewall denial");
    end

    // Reset empties the FIFO
    $display("[%0d] reset of the error records", cycle);
    cfgt_decode_misses(0, miss_line, 36, tags);
    reset_dut();
    cfg_wait_ready();
    cfgt_expect_reg(RegErrLevel, 0, '1, "ERR_LEVEL after reset");
    cfgt_expect_reg(RegErrDrops, 0, '1, "ERR_DROPS after reset");
    cfgt_expect_reg(RegIrqStatus, 0, 32'hD, "IRQ_STATUS after reset");
    $display("[%0d] cfg_errors done", cycle);
  endtask
