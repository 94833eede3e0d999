// Reads of modified lines

// Dirty BI data, read behind
task automatic sf_dirty_read_case(bit same_cycle);
  int unsigned rounds = 6;
  media_all(20, 40, 0, 1'b1);
  sf_setup(2, 1);

  for (int round = 0; round < int'(rounds); round++) begin
    int               g = 0;
    int               h = 1;
    int               i = 2;
    longint unsigned  line = longint'(round) * 3 + 1;
    int               port = sf_port(0);
    logic [DataW-1:0] owned = random_line();
    logic [DataW-1:0] data;
    bit               poison;
    int               tag_h;
    int               tag_i;
    longint           w_cycle;
    longint           b_cycle;

    // Host g takes the line
    sf_make_modified(g, sf_line(g, 0, line), owned);

    // Hold B, read from h and i
    sf_watch(0, line);
    media_stall(port, 0, 0, 100, 0, 0);
    host_read(h, sf_line(h, 0, line), META_S, tag_h);
    if (!same_cycle) wait_cycles(1 + round % 3);
    host_read(i, sf_line(i, 0, line), same_cycle ? META_E : meta_e'(round % 3), tag_i);

    // Dirty data to media
    for (int wait_count = 0; wait_count < 2000 && sf_w_cycles.size() == 0; wait_count++) begin
      @(posedge clk);
    end
    if (sf_w_cycles.size() == 0) tb_fail($sformatf("round %0d: dirty data never written", round));
    w_cycle = (sf_w_cycles.size() != 0) ? sf_w_cycles[0] : cycle;
    wait_cycles(150);
    media_stall(port, 0, 0, 0, 0, 0);
    sf_wait(h, tag_h, data, poison, "read served from dirty data");
    tb_check(!poison && data === owned,
             $sformatf("round %0d: host %0d read did not return host %0d's dirty data", round,
                       h, g));
    sf_wait(i, tag_i, data, poison, "read behind the dirty read");
    tb_check(!poison && data === owned,
             $sformatf("round %0d: host %0d read behind did not return host %0d's dirty data",
                       round, i, g));

    // No AR before the B
    b_cycle = -1;
    foreach (sf_b_cycles[k]) begin
      if (sf_b_cycles[k] > w_cycle && b_cycle < 0) b_cycle = sf_b_cycles[k];
    end
    foreach (sf_ar_cycles[k]) begin
      if (sf_ar_cycles[k] >= w_cycle && (b_cycle < 0 || sf_ar_cycles[k] <= b_cycle)) begin
        tb_fail($sformatf("round %0d: AR of the line at cycle %0d, before the B of the dirty write at cycle %0d",
                          round, sf_ar_cycles[k], b_cycle));
      end
    end
    tb_check(hosts[g].birsp_dirty.exists(sf_line(g, 0, line)) &&
             hosts[g].birsp_dirty[sf_line(g, 0, line)],
             $sformatf("round %0d: host %0d never answered dirty", round, g));
    $display("[%0d] round %0d: dirty write at %0d, its B at %0d, %0d ARs of the line", cycle,
             round, w_cycle, b_cycle, sf_ar_cycles.size());
  end
  sf_watch_port = -1;
  hosts_wait_idle();
endtask

task automatic test_sf_dirty_read_release();
  sf_dirty_read_case(1'b0);
endtask

task automatic test_sf_pipe_dirty_read_release();
  sf_dirty_read_case(1'b1);
endtask

// Reads of a modified line
task automatic test_sf_read_dirty_other();
  media_all(10, 60, 10, 1'b1);
  sf_setup(default_ways(), 1);
  for (int round = 0; round < 12; round++) begin
    int               h = round % int'(NUM_HOSTS);
    int               g = (h + 1 + round / int'(NUM_HOSTS)) % int'(NUM_HOSTS);
    int unsigned      pos = round % default_ways();
    longint unsigned  line = longint'(round) + 5;
    meta_e            meta = meta_e'(round % 3);
    logic [DataW-1:0] owned = random_line();
    logic [DataW-1:0] data;
    bit               poison;
    int               tag;
    if (g == h) g = (h + 1) % int'(NUM_HOSTS);
    sf_make_modified(g, sf_line(g, pos, line), owned);
    host_issue(h, OP_RD, meta, sf_line(h, pos, line), '0, '0, meta != META_NC, tag);
    sf_wait(h, tag, data, poison, "read of a modified line");
    tb_check(!poison && data === owned,
             $sformatf("round %0d: host %0d read meta %s did not return host %0d's data", round,
                       h, meta.name(), g));
    tb_check(!hosts[g].line_state.exists(sf_line(g, pos, line)),
             $sformatf("round %0d: host %0d kept the line after the read", round, g));
    sf_media_idle();
    tb_check(sf_media_value(pos, line) === owned,
             $sformatf("round %0d: media does not hold host %0d's dirty data", round, g));
    $display("[%0d] round %0d: host %0d read %s from host %0d's modified line", cycle, round, h,
             meta.name(), g);
  end
  hosts_wait_idle();
endtask

// Poisoned answers
task automatic test_sf_birsp_dirty_poison();
  longint unsigned sets;
  int unsigned     extents = 1;
  int              matched;
  err_rec_t        others[$];
  int              media_host[$];
  int unsigned     media_pos[$];
  longint unsigned media_idx[$];
  bit              media_optional[$];
  media_all(10, 40, 0, 1'b1);

  // Take a full set
  sets = env.sf_sets(SF_ENTRIES);
  if (sets * 17 <= longint'(MEDIA_EXTENTS / 2) * (EXTENT_BYTES >> LineOffsetW)) begin
    extents = int'((sets * 17 + (EXTENT_BYTES >> LineOffsetW) - 1) / (EXTENT_BYTES >> LineOffsetW));
  end
  sf_setup(default_ways(), extents);
  for (int round = 0; round < 6; round++) begin
    int               g = 0;
    int               h = 1;
    int               i = 2;
    int unsigned      pos = round % default_ways();
    longint unsigned  line = longint'(round) + 2;
    logic [DataW-1:0] owned = random_line();
    logic [DataW-1:0] fresh = random_line();
    logic [DataW-1:0] data;
    bit               poison;
    int               tag;

    // Poisoned dirty answer
    sf_make_modified(g, sf_line(g, pos, line), owned);
    hosts[g].bi_poison_pct = 100;
    if (round % 2 == 0) begin
      host_read(h, sf_line(h, pos, line), meta_e'(round % 3), tag);
      sf_wait(h, tag, data, poison, "read of poisoned dirty data");
      tb_check(poison, $sformatf("round %0d: read served from poisoned dirty data not poisoned",
                                 round));
      media_host.push_back(h);
      media_pos.push_back(pos);
      media_idx.push_back(line);
      media_optional.push_back(1'b1);
    end else begin
      host_write_partial(h, sf_line(h, pos, line), random_line(), random_mask(), tag);
      sf_wait(h, tag, data, poison, "partial write over poisoned dirty data");
    end
    hosts[g].bi_poison_pct = 0;

    // Media keeps the poison
    if (round % 2 == 0) begin
      host_read_wait(i, sf_line(i, pos, line), META_NC, data, poison);
      tb_check(poison, $sformatf("round %0d: media copy of poisoned dirty data not poisoned",
                                 round));
      media_host.push_back(i);
      media_pos.push_back(pos);
      media_idx.push_back(line);
      media_optional.push_back(1'b0);
    end
    host_write_wait(i, sf_line(i, pos, line), fresh, poison);
    tb_check(!poison, $sformatf("round %0d: full write poisoned", round));
    sf_expect_line(h, sf_line(h, pos, line), fresh, "after the full write");
    $display("[%0d] round %0d: poisoned dirty answer checked", cycle, round);
  end
  hosts_wait_idle();
  sf_check_records("poisoned dirty answers", matched, others);
  sf_media_poison_records("poisoned dirty answers", others, media_host, media_pos, media_idx,
                          media_optional);
  tb_check(matched == 6, $sformatf("%0d ERR_BI_POISON records for 6 poisoned dirty answers",
                                   matched));

  // Poisoned clean answers
  for (int round = 0; round < 4; round++) begin
    int               g = round % 2;
    int               h = 2;
    int unsigned      pos = round % default_ways();
    longint unsigned  line = longint'(round) + 20;
    logic [DataW-1:0] data;
    bit               poison;
    sf_fill(g, sf_line(g, pos, line), round < 2);
    hosts[g].bi_poison_pct = 100;
    hosts[g].bi_poison_clean = 1'b1;
    host_read_wait(h, sf_line(h, pos, line), META_E, data, poison);
    hosts[g].bi_poison_clean = 1'b0;
    hosts[g].bi_poison_pct = 0;
    tb_check(hosts[g].birsp_cycle.exists(sf_line(g, pos, line)) &&
             !hosts[g].birsp_dirty[sf_line(g, pos, line)],
             $sformatf("round %0d: host %0d sent no clean answer", round, g));
    tb_check(!poison, $sformatf("round %0d: read after a poisoned clean answer poisoned", round));
    $display("[%0d] round %0d: poisoned clean answer of host %0d checked", cycle, round, g);
  end
  hosts_wait_idle();
  sf_check_records("poisoned clean answers", matched, others);
  sf_no_other_records("poisoned clean answers", others);
  tb_check(matched == 0, $sformatf("%0d records for poisoned clean answers", matched));

  // Poisoned eviction answer
  if (extents == 1) begin
    $display("[%0d] eviction case skipped: a set of %0d sets needs more lines than the shared range",
             cycle, sets);
  end else begin
    logic [DataW-1:0] owned[16];
    logic [DataW-1:0] data;
    bit               poison;
    int               evicted = -1;
    for (int k = 0; k < 16; k++) begin
      owned[k] = random_line();
      sf_make_modified(0, sf_line(0, 0, sf_set_line(3, k)), owned[k]);
    end
    hosts[0].bi_poison_pct = 100;
    host_read_wait(1, sf_line(1, 0, sf_set_line(3, 16)), META_S, data, poison);
    hosts_wait_idle();
    hosts[0].bi_poison_pct = 0;
    for (int k = 0; k < 16; k++) begin
      if (hosts[0].birsp_cycle.exists(sf_line(0, 0, sf_set_line(3, k)))) evicted = k;
    end
    tb_check(evicted >= 0, "no line of the full set was evicted");
    if (evicted >= 0) begin
      host_read_wait(2, sf_line(2, 0, sf_set_line(3, evicted)), META_NC, data, poison);
      tb_check(poison && data === owned[evicted],
               $sformatf("read of line %0d after its poisoned eviction: poison %0d, data %s",
                         evicted, poison, (data === owned[evicted]) ? "as written" : "not as written"));
    end
    media_host.delete();
    media_pos.delete();
    media_idx.delete();
    media_optional.delete();
    if (evicted >= 0) begin
      media_host.push_back(2);
      media_pos.push_back(0);
      media_idx.push_back(sf_set_line(3, evicted));
      media_optional.push_back(1'b0);
    end
    sf_check_records("poisoned eviction answer", matched, others);
    sf_media_poison_records("poisoned eviction answer", others, media_host, media_pos,
                            media_idx, media_optional);
    tb_check(matched == 1, $sformatf("%0d ERR_BI_POISON records for one poisoned eviction answer",
                                     matched));
    $display("[%0d] eviction of line %0d answered with poison checked", cycle, evicted);
  end
  hosts_wait_idle();
endtask
