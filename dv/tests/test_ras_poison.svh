// Poison paths

  // Check every record field
  function automatic void ras_expect_record(err_rec_t rec, err_source_e source, err_type_e kind,
                                            int host, int tag, int port, longint addr,
                                            string what);
    tb_check(rec.source == source && rec.kind == kind && rec.host == HostW'(host) &&
             rec.tag == TagW'(tag) && rec.port == MediaW'(port) && rec.addr == HpaW'(addr),
             $sformatf("%s: record source %0d type %0d host %0d tag 0x%03h port %0d addr 0x%0h, expected %0d %0d %0d 0x%03h %0d 0x%0h",
                       what, rec.source, rec.kind, rec.host, rec.tag, rec.port, rec.addr, source,
                       kind, host, tag, port, addr));
  endfunction

  // Poison on host reads
  task automatic test_ras_poison_host();
    media_err_e kinds[3] = '{MEDIA_POISON, MEDIA_SLVERR, MEDIA_DECERR};
    u_watchdog.set_limit(100000);
    media_all(10, 40, 0, 1'b1);
    setup_default();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      foreach (kinds[k]) begin
        hpa_line_t        addr = line_at(h, 0, k % int'(dec_info[h][0].ways), 16 + k);
        int               port;
        longint           line;
        int               tag;
        logic [DataW-1:0] data;
        bit               poison;
        bit               ok;
        err_rec_t         recs[$];
        int               others;
        qr_locate(h, addr, port, line);
        shadow_full_write(h, addr, random_line());
        media_poison(port, line, kinds[k]);
        for (int i = 0; i < 2; i++) begin
          host_read(h, addr, META_NC, tag);
          host_wait(h, tag, data, poison, ok);
          tb_check(ok && poison && data == shadow_get(h, addr),
                   $sformatf("host %0d %s read %0d: poison %0d, data %s the line", h,
                             kinds[k].name(), i, poison,
                             data == shadow_get(h, addr) ? "is" : "is not"));
          wait_cycles(10);
          qr_take_records(SRC_MEDIA, ERR_MEDIA_POISON, recs, others);
          tb_check(recs.size() == 1 && others == 0,
                   $sformatf("host %0d %s read: %0d media poison records, %0d others", h,
                             kinds[k].name(), recs.size(), others));
          if (recs.size() == 1) begin
            ras_expect_record(recs[0], SRC_MEDIA, ERR_MEDIA_POISON, h, tag, port,
                              line << LineOffsetW, "host read poison");
          end
        end
        media_poison(port, line, MEDIA_OK);
      end
    end
  endtask

  // Poison on scrub reads
  task automatic test_ras_poison_scrub();
    media_err_e       kinds[3] = '{MEDIA_POISON, MEDIA_SLVERR, MEDIA_DECERR};
    int               ports[3];
    longint           lines[3];
    err_rec_t         recs[$];
    int               others;
    longint unsigned  responses = 0;
    logic [DataW-1:0] data;
    bit               poison;

    if (!FEATURE_SCRUB) begin
      tb_fail("the scrub poison test needs a build with the patrol scrub");
      return;
    end
    u_watchdog.set_limit(100000);
    media_all(10, 40, 0, 1'b1);
    setup_default();
    foreach (kinds[k]) begin
      ports[k] = k % int'(NUM_MEDIA);
      lines[k] = 8 + 5 * k;
      media_poison(ports[k], lines[k], kinds[k]);
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) responses += hosts[h].ndr_seen + hosts[h].drs_seen;
    qr_scrub_start(4);
    qr_scrub_wait_progress(30, 10000);
    qr_scrub_stop();
    wait_cycles(20);
    for (int h = 0; h < int'(NUM_HOSTS); h++) responses -= hosts[h].ndr_seen + hosts[h].drs_seen;
    tb_check(responses == 0, "a host got a response while only the scrub read");
    qr_take_records(SRC_SCRUB, ERR_SCRUB_POISON, recs, others);
    tb_check(recs.size() == 3 && others == 0,
             $sformatf("%0d scrub poison records and %0d others, expected 3 and 0", recs.size(),
                       others));
    foreach (recs[i]) begin
      int k = -1;
      foreach (kinds[j]) begin
        if (recs[i].port == MediaW'(ports[j]) && recs[i].addr == HpaW'(lines[j] << LineOffsetW))
          k = j;
      end
      tb_check(k >= 0, $sformatf("scrub record for port %0d addr 0x%0h, not a poisoned line",
                                 recs[i].port, recs[i].addr));
      if (k >= 0) begin
        ras_expect_record(recs[i], SRC_SCRUB, ERR_SCRUB_POISON, 0, 0, ports[k],
                          lines[k] << LineOffsetW, $sformatf("scrub read %s", kinds[k].name()));
      end
    end

    // Find the kept poison
    foreach (kinds[k]) begin
      hpa_line_t addr = '0;
      for (int p = 0; p < int'(dec_info[0][0].ways); p++) begin
        if (dec_info[0][0].targets[p] == ports[k]) addr = line_at(0, 0, p, lines[k]);
      end
      if (addr == '0) continue;
      host_read_wait(0, addr, META_NC, data, poison);
      tb_check(poison, $sformatf("port %0d line %0d lost its poison after the scrub read",
                                 ports[k], lines[k]));
    end
  endtask

  // Sanitize over a poisoned line
  task automatic test_ras_poison_sanitize();
    hpa_line_t        addr;
    int               port;
    longint           line;
    int unsigned      extent;
    int               reads_in_extent = 0;
    logic [31:0]      ce_before;
    logic [31:0]      ce_after;
    err_rec_t         recs[$];
    int               others;
    logic [DataW-1:0] data;
    bit               poison;
    mb_rc_e           rc;

    if (!FEATURE_DC) begin
      tb_fail("the sanitize poison test needs a build with dynamic capacity");
      return;
    end
    u_watchdog.set_limit(100000);
    media_all(10, 40, 0, 1'b1);
    setup_default();
    addr = line_at(0, 0, 0, 70);
    qr_locate(0, addr, port, line);
    extent = port * MEDIA_EXTENTS + int'(line >> (EXTENT_SHIFT - LineOffsetW));
    shadow_full_write(0, addr, random_line());
    media_poison(port, line, MEDIA_POISON);
    media_corrected(port, line + 1, 1'b1);
    host_read_wait(0, addr, META_NC, data, poison);
    tb_check(poison, "read of the poisoned line before release not poisoned");
    qr_take_records(SRC_MEDIA, ERR_MEDIA_POISON, recs, others);
    cfg_read(RegCeCount + 16'(4 * port), ce_before);

    // Release and watch zeroing
    qr_scrub_watch_start();
    cfg_release_extent(extent, 1, rc);
    tb_check(rc == MB_RC_OK, $sformatf("RELEASE_EXTENT %0d returned %s", extent, rc.name()));
    cfg_wait_extent_free(extent);
    qr_scrub_watch = 1'b0;
    foreach (qr_ar_line[port][i]) begin
      if ((qr_ar_line[port][i] >> (EXTENT_SHIFT - LineOffsetW)) == (line >> (EXTENT_SHIFT - LineOffsetW)))
        reads_in_extent++;
    end
    tb_check(reads_in_extent == 0,
             $sformatf("%0d media reads of the extent while it was sanitized", reads_in_extent));
    cfg_read(RegCeCount + 16'(4 * port), ce_after);
    tb_check(ce_after == ce_before,
             $sformatf("CE_COUNT of port %0d went from %0d to %0d while sanitizing", port,
                       ce_before, ce_after));
    qr_take_records(SRC_MEDIA, ERR_MEDIA_POISON, recs, others);
    tb_check(recs.size() == 0 && others == 0,
             $sformatf("%0d poison records and %0d others from sanitizing", recs.size(), others));

    // Next owner reads zeros
    cfg_add_extent(extent, 1, 2'b10, 1'b0, rc);
    tb_check(rc == MB_RC_OK, $sformatf("ADD_EXTENT %0d returned %s", extent, rc.name()));
    if (NUM_HOSTS > 1) begin
      int unsigned targets[MaxWays];
      dec_status_e status;
      for (int i = 0; i < MaxWays; i++) targets[i] = port;
      cfg_commit_decoder(1, 3, 64'h50_0000_0000, EXTENT_BYTES,
                         longint'(line >> (EXTENT_SHIFT - LineOffsetW)) << EXTENT_SHIFT, WAYS_1,
                         GRAN_256B, targets, 1'b0, status);
      tb_check(status == DEC_ST_OK, $sformatf("commit for the new owner returned %s",
                                              status.name()));
      dec_info[1][3].valid = (status == DEC_ST_OK);
      dec_info[1][3].hpa_base = 64'h50_0000_0000;
      dec_info[1][3].size = EXTENT_BYTES;
      dec_info[1][3].dpa_base = longint'(line >> (EXTENT_SHIFT - LineOffsetW)) << EXTENT_SHIFT;
      dec_info[1][3].ways = 1;
      dec_info[1][3].gran = 256;
      dec_info[1][3].targets = targets;
      host_read_wait(1, hpa_line_t'((64'h50_0000_0000 >> LineOffsetW) +
                                    (line & ((1 << (EXTENT_SHIFT - LineOffsetW)) - 1))),
                     META_NC, data, poison);
      tb_check(!poison && data == '0,
               $sformatf("new owner's read of the sanitized line: poison %0d, data %s", poison,
                         data == '0 ? "zero" : "not zero"));
    end
  endtask

  // Partial write to poison
  task automatic test_ras_poison_partial();
    u_watchdog.set_limit(100000);
    media_all(10, 40, 0, 1'b1);
    setup_default();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      hpa_line_t        addr = line_at(h, 0, 0, 90 + h);
      int               port;
      longint           line;
      logic [DataW-1:0] partial = random_line();
      logic [MaskW-1:0] mask = random_mask() & ~64'h1;
      logic [DataW-1:0] data;
      bit               poison;
      err_rec_t         recs[$];
      int               others;
      qr_locate(h, addr, port, line);
      shadow_full_write(h, addr, random_line());
      media_poison(port, line, MEDIA_POISON);
      host_write_partial_wait(h, addr, partial, mask, poison);
      shadow_write(h, addr, partial, mask);
      tb_check(!poison, $sformatf("host %0d: partial write to a poisoned line answered with poison", h));
      wait_cycles(10);
      qr_take_records(SRC_MEDIA, ERR_MEDIA_POISON, recs, others);
      tb_check(recs.size() == 0 && others == 0,
               $sformatf("host %0d: %0d records for a partial write to a poisoned line", h,
                         recs.size() + others));
      host_read_wait(h, addr, META_NC, data, poison);
      tb_check(poison && data == shadow_get(h, addr),
               $sformatf("host %0d: read after the partial write: poison %0d, data %s the merged line",
                         h, poison, data == shadow_get(h, addr) ? "is" : "is not"));
      shadow_full_write(h, addr, random_line());
      check_read(h, addr);
      wait_cycles(10);
      qr_take_records(SRC_MEDIA, ERR_MEDIA_POISON, recs, others);
      tb_check(recs.size() == 1 && others == 0,
               $sformatf("host %0d: %0d poison records and %0d others, expected one for the poisoned read",
                         h, recs.size(), others));
    end
  endtask

  // Denied accesses
  task automatic test_ras_poison_deny();
    if (!FEATURE_DC || NUM_HOSTS < 2) begin
      tb_fail("the denied-access test needs dynamic capacity and two hosts");
      return;
    end
    u_watchdog.set_limit(100000);
    media_all(10, 40, 0, 1'b1);
    setup_default();

    // Host 1 maps host 0's region
    begin
      dec_status_e status;
      int unsigned targets[MaxWays] = dec_info[0][0].targets;
      cfg_commit_decoder(1, 1, 64'h20_0000_0000, dec_info[0][0].size, dec_info[0][0].dpa_base,
                         ways_code(dec_info[0][0].ways), gran_code(256), targets, 1'b0, status);
      tb_check(status == DEC_ST_OK, $sformatf("alias commit returned %s", status.name()));
      dec_info[1][1] = dec_info[0][0];
      dec_info[1][1].hpa_base = 64'h20_0000_0000;
      dec_info[1][1].valid = (status == DEC_ST_OK);
    end
    for (int i = 0; i < 6; i++) begin
      hpa_line_t        addr = line_at(1, 1, i % int'(dec_info[1][1].ways), 30 + i);
      int               port;
      longint           line;
      longint unsigned  ar_before;
      longint unsigned  aw_before;
      logic [DataW-1:0] data;
      bit               poison;
      bit               ok;
      int               tag;
      err_rec_t         recs[$];
      int               others;
      bit               write = (i % 2 == 1);
      qr_locate(1, addr, port, line);
      ar_before = medias[port].ar_count;
      aw_before = medias[port].aw_count;
      if (write) host_write(1, addr, random_line(), tag);
      else host_read(1, addr, META_NC, tag);
      host_wait(1, tag, data, poison, ok);
      tb_check(ok && poison && (write || data == '0),
               $sformatf("denied %s: poison %0d, data %s", write ? "write" : "read", poison,
                         data == '0 ? "zero" : "not zero"));
      wait_cycles(10);
      tb_check(medias[port].ar_count == ar_before && medias[port].aw_count == aw_before,
               $sformatf("denied %s reached media port %0d", write ? "write" : "read", port));
      qr_take_records(SRC_HOME, ERR_DENIED, recs, others);
      tb_check(recs.size() == 1 && others == 0,
               $sformatf("denied %s: %0d ERR_DENIED records from the home and %0d others",
                         write ? "write" : "read", recs.size(), others));
      if (recs.size() == 1) begin
        ras_expect_record(recs[0], SRC_HOME, ERR_DENIED, 1, tag, port, line << LineOffsetW,
                          write ? "denied write" : "denied read");
      end
    end
  endtask
