// Stray BIRSPs

  bit sf_stray_done;

  // Wait for a quiet host
  task automatic sf_stray_quiet(int h, int limit = 20000);
    for (int waited = 0; waited < limit; waited++) begin
      if (hosts[h].line_state.size() == 0 && hosts[h].in_flight == 0 &&
          hosts[h].bi_open == 0 && model.bi_id_line[h].size() == 0) begin
        return;
      end
      @(posedge clk);
    end
    tb_fail($sformatf("host %0d still holds lines or open BIs after %0d cycles", h, limit));
  endtask

  // Send one stray BIRSP
  task automatic sf_stray_send(int h, bi_id_t id, bit dirty, string what, ref int sent);
    host_birsp_t rsp;
    rsp.id = id;
    rsp.dirty = dirty;
    rsp.poison = 1'b0;
    rsp.data = random_line();
    env.inject_birsp(h, rsp);
    sent++;
    $display("[%0d] host %0d sent a stray BIRSP id 0x%02x (%s)", cycle, h, id, what);
    wait_cycles(40);
  endtask

task automatic test_sf_stray_birsp();
  int unsigned     ops = 150;
  int              stray_host = NUM_HOSTS - 1;
  int              home = sf_port(0);
  int unsigned     rounds = 6;
  longint unsigned sets;
  longint unsigned lines_per_extent = EXTENT_BYTES >> LineOffsetW;
  int unsigned     extents;
  int unsigned     pos[$];
  longint unsigned idx[$];
  int unsigned     stray_pos[$];
  longint unsigned stray_idx[$];
  int              injected = 0;
  int              matched_total = 0;
  void'($value$plusargs("OPS=%d", ops));
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("REPEAT_MIN=%d", hosts[NUM_HOSTS-1].bi_repeat_delay_min));
  void'($value$plusargs("REPEAT_MAX=%d", hosts[NUM_HOSTS-1].bi_repeat_delay_max));

  if (NUM_HOSTS < 3) begin
    tb_fail("the stray BIRSP test needs three hosts");
    return;
  end
  u_watchdog.set_limit(400000);
  sf_stray_done = 1'b0;

  // Random credits and delays
  for (int h = 0; h < stray_host; h++) begin
    host_credits(h, $urandom_range(2, 64), $urandom_range(2, 64), $urandom_range(1, 8));
    hosts[h].withhold_pct = $urandom_range(0, 20);
    hosts[h].stall_pct = $urandom_range(0, 10);
    hosts[h].bi_delay_min = $urandom_range(0, 4);
    hosts[h].bi_delay_max = hosts[h].bi_delay_min + $urandom_range(0, 40);
    hosts[h].max_in_flight = $urandom_range(4, 32);
  end
  reset_dut();
  for (int m = 0; m < int'(NUM_MEDIA); m++) begin
    int unsigned lat = $urandom_range(1, 40);
    media_latency(m, lat, lat + $urandom_range(0, 60));
    medias[m].reorder = 1'b1;
  end

  // Three snoop-filter sets of one home: lines 0 to 2 of each for the random
  // traffic, lines 3 to 5 for the stray host
  sets = env.sf_sets(SF_ENTRIES);
  extents = int'((sets * 6 + lines_per_extent - 1) / lines_per_extent);
  if (extents > MEDIA_EXTENTS) begin
    tb_fail($sformatf("six lines of a set of %0d sets do not fit the extents of a port", sets));
    return;
  end
  sf_setup(1, extents);
  for (int unsigned set = 0; set < 3; set++) begin
    for (int unsigned k = 0; k < 3; k++) begin
      pos.push_back(0);
      idx.push_back(sf_set_line(set, k));
      stray_pos.push_back(0);
      stray_idx.push_back(sf_set_line(set, k + 3));
    end
  end
  $display("[%0d] hosts 0 to %0d share %0d lines of sets 0 to 2 of home %0d, host %0d sends strays",
           cycle, stray_host - 1, pos.size(), home, stray_host);

  // Random shared traffic
  for (int h = 0; h < stray_host; h++) begin
    fork
      automatic int hh = h;
      while (!sf_stray_done) env.shared_stream(hh, ops, pos, idx);
    join_none
  end

  for (int round = 0; round < int'(rounds); round++) begin
    int               tags[$];
    int               writers[$];
    logic [DataW-1:0] data;
    bit               poison;
    int               matched;
    err_rec_t         others[$];
    longint unsigned  repeats = hosts[stray_host].birsp_repeat_count;

    // Hold nine lines exclusive, so that eight writes take every request slot of
    // the home and the write of the last line waits for the first slot that an
    // answer frees. The lines stay clean, so a repeat that the home may take as
    // the answer of a BI it launched just before carries the same answer.
    for (int i = 0; i < stray_idx.size(); i++) begin
      sf_fill(stray_host, sf_line(stray_host, stray_pos[i], stray_idx[i]), 1'b1);
    end

    // Late and repeated answers
    hosts[stray_host].bi_delay_min = 16;
    hosts[stray_host].bi_delay_max = 64;
    hosts[stray_host].bi_repeat = 1'b1;
    foreach (stray_idx[i]) begin
      int writer = (i + round) % stray_host;
      int tag;
      host_write(writer, sf_line(writer, stray_pos[i], stray_idx[i]), random_line(), tag);
      tags.push_back(tag);
      writers.push_back(writer);
    end
    foreach (tags[i]) sf_wait(writers[i], tags[i], data, poison, "write of a stray host's line");
    sf_stray_quiet(stray_host);
    hosts[stray_host].bi_repeat = 1'b0;
    $display("[%0d] round %0d: %0d answers repeated %0d to %0d cycles later", cycle, round,
             hosts[stray_host].birsp_repeat_count - repeats,
             hosts[stray_host].bi_repeat_delay_min, hosts[stray_host].bi_repeat_delay_max);

    // Repeat three old answers
    for (int i = 0; i < 3 && i < hosts[stray_host].birsp_log.size(); i++) begin
      host_birsp_t rsp = hosts[stray_host].birsp_log[hosts[stray_host].birsp_log.size() - 1 - i];
      sf_stray_send(stray_host, rsp.id, rsp.dirty, "late answer", injected);
    end

    // Ids open for other hosts
    for (int g = 0; g < stray_host; g++) begin
      int id;
      if (model.bi_id_line[g].first(id)) begin
        sf_stray_send(stray_host, bi_id_t'(id), round % 2, $sformatf("BI open for host %0d", g),
                      injected);
      end
    end

    // Invented ids: a slot above every slot of the engine, a random slot of the
    // busy home, and a slot of a home with no shared lines
    sf_stray_send(stray_host, bi_id_t'((home << BiSlotW) | $urandom_range(12, 15)), 1'b0,
                  "slot above the engine's slots", injected);
    sf_stray_send(stray_host, bi_id_t'((home << BiSlotW) | $urandom_range(0, 11)), 1'b1,
                  "random slot of the busy home", injected);
    if (NUM_MEDIA > 1) begin
      sf_stray_send(stray_host,
                    bi_id_t'((((home + 1 + round) % NUM_MEDIA) << BiSlotW) | $urandom_range(0, 15)),
                    1'b0, "slot of an idle home", injected);
    end

    // One record per stray
    sf_check_records($sformatf("round %0d", round), matched, others);
    sf_no_other_records($sformatf("round %0d", round), others);
    matched_total += matched;
  end
  sf_stray_done = 1'b1;
  wait fork;
  hosts_wait_idle();
  sf_check_single_writer(pos, idx);
  sf_check_single_writer(stray_pos, stray_idx);

  // Report repeat margins
  begin
    string gaps = "";
    foreach (hosts[stray_host].repeat_gaps[i]) begin
      gaps = $sformatf("%s %0d", gaps, hosts[stray_host].repeat_gaps[i]);
    end
    $display("[%0d] %0d repeats were followed within 64 cycles by a BIREQ of their id to host %0d, after:%s",
             cycle, hosts[stray_host].repeat_gaps.size(), stray_host, gaps);
    $display("[%0d] %0d BIs reached their host within %0d cycles of a stray of their id, so the home could take either",
             cycle, model.count_free_birsp, lpc_ref_pkg::StrayWindow);
    $display("[%0d] %0d of them ended before their host answered, so the home took a stray as the answer",
             cycle, model.count_stray_taken);
  end

  // One record per stray
  $display("[%0d] %0d stray answers injected, %0d repeated, %0d ERR_BI_UNEXPECTED records",
           cycle, injected, hosts[stray_host].birsp_repeat_count, matched_total);
  tb_check(matched_total == injected + int'(hosts[stray_host].birsp_repeat_count),
           $sformatf("%0d records for %0d stray answers", matched_total,
                     injected + int'(hosts[stray_host].birsp_repeat_count)));

  // Read every line back
  foreach (pos[i]) begin
    logic [DataW-1:0] data;
    bit               poison;
    int               h = i % stray_host;
    hpa_line_t        addr = sf_line(h, pos[i], idx[i]);
    if (hosts[h].line_state.exists(addr) && hosts[h].line_state[addr] == LINE_M) begin
      h = (h + 1) % stray_host;
      addr = sf_line(h, pos[i], idx[i]);
    end
    host_read_wait(h, addr, META_NC, data, poison);
    tb_check(!poison, $sformatf("read back of line %0d poisoned", i));
  end
  foreach (stray_idx[i]) begin
    logic [DataW-1:0] data;
    bit               poison;
    host_read_wait(stray_host, sf_line(stray_host, stray_pos[i], stray_idx[i]), META_NC, data,
                   poison);
    tb_check(!poison, $sformatf("read back of the stray host's line %0d poisoned", i));
  end
  $display("[%0d] %0d lines read back", cycle, pos.size() + stray_idx.size());
endtask
