// Dirty and poisoned BI answers

// Match the records of a test. The model matches the BI poison records and the
// write records of refused dirty data, and the media poison records must be
// those of the listed reads.
task automatic sf_model_records(string what, int expect_matched, int expect_writes,
                                int host_q[$], int unsigned pos[$], longint unsigned idx[$]);
  int       matched;
  int       writes = 0;
  err_rec_t others[$];
  err_rec_t rest[$];
  bit       optional[$];
  sf_check_records(what, matched, others);
  foreach (others[i]) begin
    if (others[i].kind == ERR_MEDIA_WRITE) writes++;
    else rest.push_back(others[i]);
  end
  foreach (pos[j]) optional.push_back(1'b0);
  sf_media_poison_records(what, rest, host_q, pos, idx, optional);
  tb_check(writes == expect_writes,
           $sformatf("%s: %0d ERR_MEDIA_WRITE records, expected %0d", what, writes,
                     expect_writes));
  tb_check(matched == expect_matched,
           $sformatf("%s: the model matched %0d records, expected %0d", what, matched,
                     expect_matched));
endtask

function automatic string short_line(logic [DataW-1:0] data);
  return $sformatf("%016h..%016h", data[DataW-1-:64], data[63:0]);
endfunction

function automatic logic [DataW-1:0] sf_merge(logic [DataW-1:0] base, logic [DataW-1:0] data,
                                             logic [MaskW-1:0] mask);
  logic [DataW-1:0] value = base;
  for (int b = 0; b < MaskW; b++) begin
    if (mask[b]) value[b*8+:8] = data[b*8+:8];
  end
  return value;
endfunction

// Two holders of a shared line answer one BI dirty, one of them with poison. The
// host BFM breaks the host rules here on purpose, because both hold the line
// shared. The data of either answer is accepted, with the OR of their poison.
task automatic test_sf_dirty_poison_or();
  int              media_host[$];
  int unsigned     media_pos[$];
  longint unsigned media_idx[$];
  media_all(10, 40, 0, 1'b1);
  sf_setup(2, 1);

  for (int round = 0; round < 4; round++) begin
    int               h = 0;
    int               g[2] = '{1, 2};
    int               reader = 3;
    int unsigned      pos = round % 2;
    longint unsigned  line = longint'(round) + 3;
    int               poisoned = round % 2;
    logic [DataW-1:0] answer[2];
    logic [DataW-1:0] data;
    logic [DataW-1:0] wdata;
    logic [MaskW-1:0] mask;
    bit               poison;
    int               tag;

    // Force dirty answers
    for (int k = 0; k < 2; k++) sf_fill(g[k], sf_line(g[k], pos, line), 1'b0);
    for (int k = 0; k < 2; k++) begin
      answer[k] = random_line();
      hosts[g[k]].bi_force_data[sf_line(g[k], pos, line)] = answer[k];
      hosts[g[k]].bi_force_poison[sf_line(g[k], pos, line)] = (k == poisoned);
    end

    // Answer order of g[1]
    hosts[g[0]].bi_delay_min = 0;
    hosts[g[0]].bi_delay_max = 0;
    hosts[g[1]].bi_delay_min = 40;
    hosts[g[1]].bi_delay_max = 40;

    if (round < 2) begin
      // Read exclusive
      host_read(h, sf_line(h, pos, line), META_E, tag);
      sf_wait(h, tag, data, poison, "RD E answered dirty by two holders");
      tb_check(poison, $sformatf("round %0d: DRS without poison after two dirty answers, one poisoned",
                                 round));
      tb_check(data === answer[0] || data === answer[1],
               $sformatf("round %0d: DRS data %s is neither dirty answer", round,
                         short_line(data)));
      media_host.push_back(h);
    end else begin
      // Partial write over dirty data
      wdata = random_line();
      mask = (random_mask() & ~MaskW'(1)) | MaskW'(2);
      host_write_partial(h, sf_line(h, pos, line), wdata, mask, tag);
      sf_wait(h, tag, data, poison, "WRP answered dirty by two holders");
      tb_check(!poison, $sformatf("round %0d: WRP NDR poisoned, its own write succeeded", round));
      host_read_wait(reader, sf_line(reader, pos, line), META_NC, data, poison);
      tb_check(poison, $sformatf("round %0d: line under the WRP read without poison", round));
      tb_check(data === sf_merge(answer[0], wdata, mask) ||
               data === sf_merge(answer[1], wdata, mask),
               $sformatf("round %0d: read after the WRP is neither dirty answer with its bytes",
                         round));
      media_host.push_back(reader);
    end
    media_pos.push_back(pos);
    media_idx.push_back(line);

    for (int k = 0; k < 2; k++) begin
      tb_check(hosts[g[k]].birsp_dirty.exists(sf_line(g[k], pos, line)) &&
               hosts[g[k]].birsp_dirty[sf_line(g[k], pos, line)],
               $sformatf("round %0d: host %0d sent no dirty answer", round, g[k]));
      hosts[g[k]].bi_delay_min = 0;
      hosts[g[k]].bi_delay_max = 8;
    end
    $display("[%0d] round %0d: %s over two dirty answers, host %0d's poisoned, checked", cycle,
             round, (round < 2) ? "RD E" : "WRP", g[poisoned]);
  end
  hosts_wait_idle();
  sf_model_records("two dirty answers", 4, 0, media_host, media_pos, media_idx);
  tb_check(model.count_dirty_poison_or == 4,
           $sformatf("the model saw %0d writes of mixed dirty answers, expected 4",
                     model.count_dirty_poison_or));
endtask

// A read takes dirty data from a BIRSP and media refuses its write, so the read
// gets zero data with poison and the line is not read again
task automatic test_sf_dirty_write_refused();
  int              media_host[$];
  int unsigned     media_pos[$];
  longint unsigned media_idx[$];
  meta_e           metas[4] = '{META_E, META_S, META_NC, META_E};
  int              records = 0;
  media_all(10, 40, 0, 1'b1);
  sf_setup(2, 1);

  for (int round = 0; round < 4; round++) begin
    int               g = 0;
    int               h = 1;
    int               i = 2;
    int unsigned      pos = round % 2;
    longint unsigned  line = longint'(round) + 3;
    int               port = sf_port(pos);
    longint           mline = env.shared_media_line(line);
    meta_e            meta = metas[round];
    bit               bi_poison = (round == 3);
    logic [DataW-1:0] data;
    bit               poison;
    int               tag;
    longint           drs_cycle;
    longint unsigned  bireqs;
    int               ar_count;

    // Media fails every write
    sf_make_modified(g, sf_line(g, pos, line), random_line());
    media_write_error(port, mline, 1'b1);
    if (bi_poison) hosts[g].bi_poison_pct = 100;
    sf_watch(pos, line);
    host_read(h, sf_line(h, pos, line), meta, tag);
    sf_wait(h, tag, data, poison, "read whose dirty data media refused");
    ar_count = sf_ar_cycles.size();
    drs_cycle = cycle;
    hosts[g].bi_poison_pct = 0;
    tb_check(poison && data == '0,
             $sformatf("round %0d: read meta %s got poison %0d data %s, expected zero data with poison",
                       round, meta.name(), poison, short_line(data)));
    tb_check(hosts[g].birsp_dirty.exists(sf_line(g, pos, line)) &&
             hosts[g].birsp_dirty[sf_line(g, pos, line)],
             $sformatf("round %0d: host %0d sent no dirty answer", round, g));
    tb_check(sf_w_cycles.size() == 1,
             $sformatf("round %0d: %0d writes of the line before the DRS, expected the dirty data once",
                       round, sf_w_cycles.size()));
    tb_check(ar_count == 0,
             $sformatf("round %0d: %0d ARs of the line before the DRS, expected none", round,
                       ar_count));
    media_write_error(port, mline, 1'b0);
    records += bi_poison ? 2 : 1;

    // Exclusive holder invalidated
    bireqs = hosts[h].bireq_seen;
    host_read_wait(i, sf_line(i, pos, line), META_NC, data, poison);
    tb_check(!poison, $sformatf("round %0d: read of the line after the refused write poisoned",
                                round));
    if (meta == META_E) begin
      tb_check(hosts[h].bireq_seen > bireqs && hosts[h].birsp_cycle.exists(sf_line(h, pos, line))
               && hosts[h].birsp_cycle[sf_line(h, pos, line)] > drs_cycle,
               $sformatf("round %0d: RD NC of host %0d sent no BIREQ to host %0d, the exclusive holder after its poisoned DRS",
                         round, i, h));
    end
    $display("[%0d] round %0d: read meta %s with a refused dirty write%s checked", cycle, round,
             meta.name(), bi_poison ? ", the answer poisoned," : "");
  end
  hosts_wait_idle();
  sf_model_records("refused dirty writes", records, 4, media_host, media_pos, media_idx);
  tb_check(model.count_refused_read == 4,
           $sformatf("the model saw %0d zero DRSs of refused dirty writes, expected 4",
                     model.count_refused_read));
endtask

// A host whose RD S or RD E returned poison stays a holder, and exclusive after
// RD E, so the next request of another host invalidates it first and its
// writeback is written
task automatic test_sf_holder_after_poison();
  int              media_host[$];
  int unsigned     media_pos[$];
  longint unsigned media_idx[$];
  media_err_e      kinds[6] = '{MEDIA_POISON, MEDIA_SLVERR, MEDIA_DECERR, MEDIA_POISON,
                                MEDIA_OK, MEDIA_POISON};
  meta_e           metas[6] = '{META_S, META_E, META_S, META_E, META_E, META_E};
  int              records = 0;
  media_all(10, 40, 0, 1'b1);
  sf_setup(2, 1);

  for (int round = 0; round < 6; round++) begin
    int               g = 3;
    int               h = 1;
    int               i = 2;
    int unsigned      pos = round % 2;
    longint unsigned  line = longint'(round) + 3;
    int               port = sf_port(pos);
    longint           mline = env.shared_media_line(line);
    media_err_e       kind = kinds[round];
    meta_e            meta = metas[round];
    bit               refused = (kind == MEDIA_OK);
    hpa_line_t        addr = sf_line(h, pos, line);
    logic [DataW-1:0] data;
    logic [DataW-1:0] wdata = random_line();
    bit               poison;
    int               tag;
    longint           drs_cycle;
    longint unsigned  bireqs;
    string            follow;

    // Poison the read of host h: from media, or by a refused write of dirty data
    if (refused) begin
      sf_make_modified(g, sf_line(g, pos, line), random_line());
      media_write_error(port, mline, 1'b1);
    end else begin
      media_poison(port, mline, kind);
    end
    host_read(h, addr, meta, tag);
    sf_wait(h, tag, data, poison, "read that returns poison");
    drs_cycle = cycle;
    tb_check(poison, $sformatf("round %0d: read meta %s of a line with %s returned no poison",
                               round, meta.name(), refused ? "a refused dirty write" : kind.name()));
    if (refused) begin
      media_write_error(port, mline, 1'b0);
      records++;
    end else begin
      media_poison(port, mline, MEDIA_OK);
      media_host.push_back(h);
      media_pos.push_back(pos);
      media_idx.push_back(line);
    end

    // The next request of the line: another host's, or host h's own writeback
    bireqs = hosts[h].bireq_seen;
    case (round)
      0: begin
        follow = "RD E";
        host_read_wait(i, sf_line(i, pos, line), META_E, data, poison);
      end
      1: begin
        follow = "RD NC";
        host_read_wait(i, sf_line(i, pos, line), META_NC, data, poison);
      end
      2: begin
        follow = "WR";
        host_write_wait(i, sf_line(i, pos, line), wdata, poison);
      end
      5: begin
        follow = "writeback";
        env.host_issue(h, OP_WR, META_WB, addr, wdata, '1, 1'b0, tag);
        sf_wait(h, tag, data, poison, "writeback of the exclusive holder");
      end
      default: begin
        follow = "RD S";
        host_read_wait(i, sf_line(i, pos, line), META_S, data, poison);
      end
    endcase
    tb_check(!poison, $sformatf("round %0d: %s after the poisoned DRS poisoned", round, follow));
    if (round == 5) begin
      host_read_wait(i, sf_line(i, pos, line), META_NC, data, poison);
      tb_check(!poison && data === wdata,
               $sformatf("round %0d: the writeback of host %0d, exclusive after RD E with poison, was not written",
                         round, h));
    end else begin
      tb_check(hosts[h].bireq_seen > bireqs && hosts[h].birsp_cycle.exists(addr) &&
               hosts[h].birsp_cycle[addr] > drs_cycle,
               $sformatf("round %0d: %s of host %0d sent no BIREQ to host %0d, a holder after its poisoned RD %s",
                         round, follow, i, h, (meta == META_E) ? "E" : "S"));
    end
    $display("[%0d] round %0d: RD %s with %s, then %s, checked", cycle, round,
             (meta == META_E) ? "E" : "S", refused ? "a refused dirty write" : kind.name(), follow);
  end
  hosts_wait_idle();
  sf_model_records("holders after poison", records, records, media_host, media_pos, media_idx);
  tb_check(model.count_poison_holder_bi == 5,
           $sformatf("the model saw %0d BIREQs to holders after a poisoned DRS, expected 5",
                     model.count_poison_holder_bi));
endtask

// A WRP with every mask bit set over poisoned dirty data clears the poison of
// the line, after one poisoned answer and after two answers of which one is
// poisoned
task automatic test_sf_poison_wrp_full_mask();
  int              media_host[$];
  int unsigned     media_pos[$];
  longint unsigned media_idx[$];
  media_all(10, 40, 0, 1'b1);
  sf_setup(2, 1);

  for (int round = 0; round < 2; round++) begin
    int               h = 0;
    int               g[2] = '{1, 2};
    int               reader = 3;
    int unsigned      pos = round % 2;
    longint unsigned  line = longint'(round) + 3;
    logic [DataW-1:0] wdata = random_line();
    logic [DataW-1:0] data;
    bit               poison;
    int               tag;

    if (round == 0) begin
      // Poisoned modified holder
      sf_make_modified(g[0], sf_line(g[0], pos, line), random_line());
      hosts[g[0]].bi_poison_pct = 100;
    end else begin
      // Poisoned forced dirty answers
      for (int k = 0; k < 2; k++) sf_fill(g[k], sf_line(g[k], pos, line), 1'b0);
      for (int k = 0; k < 2; k++) begin
        hosts[g[k]].bi_force_data[sf_line(g[k], pos, line)] = random_line();
        hosts[g[k]].bi_force_poison[sf_line(g[k], pos, line)] = (k == 0);
      end
      hosts[g[1]].bi_delay_min = 40;
      hosts[g[1]].bi_delay_max = 40;
    end

    host_write_partial(h, sf_line(h, pos, line), wdata, '1, tag);
    sf_wait(h, tag, data, poison, "WRP with every mask bit set over poisoned dirty data");
    hosts[g[0]].bi_poison_pct = 0;
    hosts[g[1]].bi_delay_min = 0;
    hosts[g[1]].bi_delay_max = 8;
    tb_check(!poison, $sformatf("round %0d: WRP NDR poisoned, its own write succeeded", round));
    tb_check(hosts[g[0]].birsp_dirty.exists(sf_line(g[0], pos, line)) &&
             hosts[g[0]].birsp_dirty[sf_line(g[0], pos, line)],
             $sformatf("round %0d: host %0d sent no dirty answer", round, g[0]));

    // Line holds the WRP data
    host_read_wait(reader, sf_line(reader, pos, line), META_NC, data, poison);
    tb_check(!poison && data === wdata,
             $sformatf("round %0d: read after the WRP: poison %0d, data %s", round, poison,
                       (data === wdata) ? "as written" : "not as written"));
    $display("[%0d] round %0d: WRP with every mask bit set over %s checked", cycle, round,
             (round == 0) ? "a poisoned dirty answer" : "two dirty answers, one poisoned");
  end
  hosts_wait_idle();
  sf_model_records("WRP with every mask bit set", 2, 0, media_host, media_pos, media_idx);
endtask
