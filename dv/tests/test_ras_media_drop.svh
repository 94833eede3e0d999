// Media-side record loss

task automatic test_ras_media_drop();
  int unsigned     lines = 16;
  int              port;
  longint          first[2];
  longint unsigned ar_before;
  longint unsigned r_before;
  longint unsigned b_before;
  longint unsigned poison_before[2];
  longint unsigned made;
  int              read_tags[$];
  int              write_tags[$];
  err_rec_t        recs[$];
  logic [31:0]     drops;
  int unsigned     kept_read;
  int unsigned     kept_write;

  if (NUM_HOSTS < 2) begin
    tb_fail("the media record drop test needs at least two hosts");
    return;
  end
  media_all(20, 20, 0, 1'b1);
  setup_default();

  // Poison reads, fail writes
  port = int'(dec_info[0][0].targets[0]);
  if (int'(dec_info[1][0].targets[0]) != port) begin
    tb_fail($sformatf("hosts 0 and 1 start at ports %0d and %0d, not one port", port,
                      dec_info[1][0].targets[0]));
    return;
  end
  for (int h = 0; h < 2; h++) begin
    first[h] = longint'(dec_info[h][0].dpa_base >> LineOffsetW);
    poison_before[h] = hosts[h].poison_seen;
  end
  for (int k = 0; k < int'(lines); k++) begin
    media_poison(port, first[0] + k, MEDIA_POISON);
    media_write_error(port, first[1] + k, 1'b1);
  end
  qr_expect_reg(RegErrLevel, 0, '1, "ERR_LEVEL before the burst");
  qr_expect_reg(RegErrDrops, 0, '1, "ERR_DROPS before the burst");

  // Send with R and B held
  media_stall(port, 0, 0, 100, 0, 100);
  ar_before = medias[port].ar_count;
  r_before = qr_r_errors;
  b_before = qr_b_errors;
  for (int k = 0; k < int'(lines); k++) begin
    int tag;
    host_read(0, line_at(0, 0, 0, k), META_NC, tag);
    read_tags.push_back(tag);
    host_write(1, line_at(1, 0, 0, k), random_line(), tag);
    write_tags.push_back(tag);
  end
  for (int waited = 0; medias[port].pending < 2 * lines; waited++) begin
    if (waited > 2000) begin
      tb_fail($sformatf("media %0d holds %0d responses, not %0d", port, medias[port].pending,
                        2 * lines));
      return;
    end
    @(posedge clk);
  end
  wait_cycles(medias[port].lat_max + 4);
  tb_check(medias[port].ar_count == ar_before + lines,
           $sformatf("media %0d took %0d reads, not %0d", port,
                     medias[port].ar_count - ar_before, lines));

  // Release R and B together
  $display("[%0d] %0d poisoned R and %0d failing B held at media %0d, releasing", cycle, lines,
           lines, port);
  media_stall(port, 0, 0, 0, 0, 0);
  foreach (read_tags[i]) begin
    logic [DataW-1:0] data;
    bit               poison;
    bit               ok;
    host_wait(0, read_tags[i], data, poison, ok);
    tb_check(ok && poison, $sformatf("read %0d of a poisoned line: done %0d poison %0d", i, ok,
                                     poison));
  end
  foreach (write_tags[i]) begin
    logic [DataW-1:0] data;
    bit               poison;
    bit               ok;
    host_wait(1, write_tags[i], data, poison, ok);
    tb_check(ok, $sformatf("write %0d to a failing line never completed", i));
  end
  wait_cycles(50);
  made = (hosts[0].poison_seen - poison_before[0]) + (hosts[1].poison_seen - poison_before[1]);
  $display("[%0d] %0d R errors, %0d B errors, %0d poisoned responses", cycle,
           qr_r_errors - r_before, qr_b_errors - b_before, made);
  tb_check(qr_r_errors - r_before == lines && qr_b_errors - b_before == lines,
           $sformatf("media %0d returned %0d R and %0d B errors, not %0d each", port,
                     qr_r_errors - r_before, qr_b_errors - b_before, lines));
  tb_check(made == 2 * lines, $sformatf("%0d poisoned responses for %0d media errors", made,
                                        2 * lines));

  // Read kept and lost records
  cfg_drain_errors(recs);
  cfg_read(RegErrDrops, drops);
  kept_read = 0;
  kept_write = 0;
  foreach (recs[i]) begin
    bit read_record = recs[i].kind == ERR_MEDIA_POISON && int'(recs[i].host) == 0;
    bit write_record = recs[i].kind == ERR_MEDIA_WRITE && int'(recs[i].host) == 1;
    tb_check(recs[i].source == SRC_MEDIA && int'(recs[i].port) == port &&
             (read_record || write_record),
             $sformatf("record %0d: source %0d type %0d host %0d port %0d, not one of the burst",
                       i, recs[i].source, recs[i].kind, recs[i].host, recs[i].port));
    if (read_record) kept_read++;
    if (write_record) kept_write++;
  end
  $display("[%0d] %0d records kept (%0d poison, %0d write), ERR_DROPS %0d", cycle, recs.size(),
           kept_read, kept_write, drops);
  tb_check(drops != 0, "no record lost although R and B errors arrived together at one home");
  tb_check(longint'(recs.size()) + longint'(drops) == longint'(made),
           $sformatf("%0d records kept and %0d dropped, %0d made", recs.size(), drops, made));
  tb_check(kept_read == lines, $sformatf("%0d of %0d read records kept, the queue keeps R",
                                         kept_read, lines));
  tb_check(kept_write + drops == lines,
           $sformatf("%0d write records kept and %0d dropped, %0d made", kept_write, drops,
                     lines));
  qr_expect_reg(RegErrLevel, 0, '1, "ERR_LEVEL after draining");
endtask
