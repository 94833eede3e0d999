// Snoop-filter evictions

  localparam int unsigned SfWays = 16;

  // Lines of one set
  function automatic hpa_line_t sf_set_hpa(int h, int unsigned k, int unsigned set = 0);
    return sf_line(h, 0, sf_set_line(set, k));
  endfunction

  // Region for two sets
  task automatic sf_evict_setup();
    longint unsigned sets = env.sf_sets(SF_ENTRIES);
    int unsigned     extents = int'((sets * (3 * SfWays) * 64 + EXTENT_BYTES - 1) / EXTENT_BYTES);
    if (extents > MEDIA_EXTENTS / 2) begin
      tb_fail($sformatf("%0d sets need %0d extents per port, the build has %0d", sets, extents,
                        MEDIA_EXTENTS));
      extents = MEDIA_EXTENTS / 2;
    end
    sf_setup(1, extents);
    $display("[%0d] %0d snoop-filter sets per home, lines of set 0 are %0d apart", cycle, sets,
             sets);
  endtask

  // Fill 16 lines of set 0
  task automatic sf_fill_set(int h, bit exclusive);
    for (int k = 0; k < int'(SfWays); k++) sf_fill(h, sf_set_hpa(h, k), exclusive);
    $display("[%0d] host %0d holds %0d lines of one set", cycle, h, SfWays);
  endtask

// Eviction meets P0 to P2
task automatic test_sf_eviction_hazard();
  media_all(5, 30, 0, 1'b1);
  sf_evict_setup();
  for (int round = 0; round < 6; round++) begin
    int tag;
    int tags[$];
    sf_fill_set(0, 1'b0);
    host_read(1, sf_set_hpa(1, SfWays + round), META_S, tag);
    wait_cycles(round);
    for (int k = 0; k < int'(SfWays); k++) begin
      int t;
      host_write(2, sf_set_hpa(2, k), random_line(), t);
      if (NUM_HOSTS > 3) host_read(3, sf_set_hpa(3, k), META_E, t);
    end
    hosts_wait_idle();
    $display("[%0d] round %0d done, %0d BIREQs to host 0 so far", cycle, round, sf_bireqs(0));
  end
endtask

// Eviction of a line whose write waits for B
// The same host writes the line twice, so the line must end with the second write.
task automatic test_sf_victim_lost_write();
  media_all(5, 30, 0, 1'b1);
  sf_evict_setup();
  for (int round = 0; round < 4; round++) begin
    int               victim = round * 3;
    logic [DataW-1:0] first = random_line();
    logic [DataW-1:0] second = random_line();
    logic [DataW-1:0] data;
    bit               poison;
    int               tag_first;
    int               tag_second;
    int               tag_new;
    sf_fill_set(0, 1'b0);
    media_stall(sf_port(0), 0, 0, 100, 0, 0);
    host_write(1, sf_set_hpa(1, victim), first, tag_first);
    wait_cycles(20);
    host_write(1, sf_set_hpa(1, victim), second, tag_second);
    host_read(2, sf_set_hpa(2, SfWays + round), META_S, tag_new);
    wait_cycles(200);
    media_stall(sf_port(0), 0, 0, 0, 0, 0);
    sf_wait(1, tag_first, data, poison, "first write");
    sf_wait(1, tag_second, data, poison, "second write");
    sf_wait(2, tag_new, data, poison, "read of a new line");
    sf_media_idle();
    tb_check(sf_media_value(0, sf_set_line(0, victim)) === second,
             $sformatf("round %0d: media does not end with the second write", round));
    sf_expect_line(3 % NUM_HOSTS, sf_set_hpa(3 % NUM_HOSTS, victim), second,
                   "after two writes of one host");
    $display("[%0d] round %0d: line %0d kept the later write", cycle, round, victim);
  end
  hosts_wait_idle();
endtask

// Read with AR out
task automatic test_sf_victim_read_overtaken();
  media_all(5, 30, 0, 1'b1);
  sf_evict_setup();
  for (int round = 0; round < 4; round++) begin
    int               victim = round * 4 + 1;
    logic [DataW-1:0] old_value;
    logic [DataW-1:0] later = random_line();
    logic [DataW-1:0] data;
    bit               poison;
    int               tag_rd;
    int               tag_wr;
    int               tag_new;
    longint           ar_cycle;
    sf_fill_set(0, 1'b0);
    old_value = sf_media_value(0, sf_set_line(0, victim));
    media_latency(sf_port(0), 300, 300);
    sf_watch(0, sf_set_line(0, victim));
    host_read(1, sf_set_hpa(1, victim), META_NC, tag_rd);
    for (int k = 0; k < 400 && sf_ar_cycles.size() == 0; k++) @(posedge clk);
    ar_cycle = (sf_ar_cycles.size() != 0) ? sf_ar_cycles[0] : -1;
    tb_check(ar_cycle >= 0, $sformatf("round %0d: read never reached media", round));
    host_read(2, sf_set_hpa(2, SfWays + round), META_S, tag_new);
    wait_cycles(2);
    host_write(3 % NUM_HOSTS, sf_set_hpa(3 % NUM_HOSTS, victim), later, tag_wr);
    sf_wait(1, tag_rd, data, poison, "read with its AR out");
    tb_check(!poison && data === old_value,
             $sformatf("round %0d: read whose AR left at cycle %0d returned a later write",
                       round, ar_cycle));
    media_latency(sf_port(0), 5, 30);
    sf_wait(3 % NUM_HOSTS, tag_wr, data, poison, "write");
    sf_wait(2, tag_new, data, poison, "read of a new line");
    sf_expect_line(1, sf_set_hpa(1, victim), later, "after the write");
    $display("[%0d] round %0d: read kept the value before the write", cycle, round);
  end
  sf_watch_port = -1;
  hosts_wait_idle();
endtask

// RD E behind a victim read
task automatic test_sf_victim_second_bi();
  media_all(5, 30, 0, 1'b1);
  sf_evict_setup();
  for (int round = 0; round < 4; round++) begin
    int               victim = round * 4 + 2;
    logic [DataW-1:0] data;
    bit               poison;
    int               tag_rd;
    int               tag_ex;
    int               tag_new;
    sf_fill_set(0, 1'b0);
    media_latency(sf_port(0), 200, 200);
    host_read(1, sf_set_hpa(1, victim), META_S, tag_rd);
    wait_cycles(round);
    host_read(2, sf_set_hpa(2, victim), META_E, tag_ex);
    host_read(3 % NUM_HOSTS, sf_set_hpa(3 % NUM_HOSTS, SfWays + round), META_S, tag_new);
    sf_wait(1, tag_rd, data, poison, "read");
    sf_wait(2, tag_ex, data, poison, "exclusive read");
    sf_wait(3 % NUM_HOSTS, tag_new, data, poison, "read of a new line");
    media_latency(sf_port(0), 5, 30);
    $display("[%0d] round %0d done", cycle, round);
  end
  hosts_wait_idle();
endtask

// Eviction meets a writeback
task automatic test_sf_eviction_writeback();
  media_all(5, 40, 10, 1'b1);
  sf_evict_setup();
  for (int round = 0; round < 3; round++) begin
    logic [DataW-1:0] last[SfWays];
    for (int k = 0; k < int'(SfWays); k++) begin
      last[k] = random_line();
      sf_make_modified(0, sf_set_hpa(0, k), last[k]);
    end
    fork
      begin
        for (int k = 0; k < int'(SfWays); k++) begin
          int tag;
          host_writeback(0, sf_set_hpa(0, k), k % 3 == 2, '1, tag);
          if (k % 2 == 1) wait_cycles(1);
        end
      end
      begin
        wait_cycles(round * 2);
        for (int n = 0; n < 4; n++) begin
          int tag;
          host_read(1, sf_set_hpa(1, SfWays + 4 * round + n), META_E, tag);
        end
      end
    join
    hosts_wait_idle();

    // Later write wins
    for (int k = 0; k < int'(SfWays); k++) begin
      bit poison;
      last[k] = random_line();
      host_write_wait(2, sf_set_hpa(2, k), last[k], poison);
    end
    for (int k = 0; k < int'(SfWays); k++) begin
      sf_expect_line(3 % NUM_HOSTS, sf_set_hpa(3 % NUM_HOSTS, k), last[k], "after the writebacks");
    end
    $display("[%0d] round %0d: %0d writebacks against evictions done", cycle, round, SfWays);
  end
  hosts_wait_idle();
endtask

// Full set waiting on BIs
task automatic test_sf_evict_all_busy();
  media_all(5, 30, 0, 1'b1);
  sf_evict_setup();
  for (int round = 0; round < 3; round++) begin
    longint unsigned  start_count = sf_bireqs(0);
    longint           released;
    logic [DataW-1:0] data;
    bit               poison;
    int               tags[SfWays];
    int               new_tags[6];
    int               new_hosts[6];
    for (int k = 0; k < int'(SfWays); k++) begin
      if (k % 2 == 0) sf_make_modified(0, sf_set_hpa(0, k, round), random_line());
      else sf_fill(0, sf_set_hpa(0, k, round), 1'b1);
    end

    // Host 1 asks every line
    env.bi_hold(0, 1'b1);
    for (int k = 0; k < int'(SfWays); k++) host_read(1, sf_set_hpa(1, k, round), META_E, tags[k]);
    wait_cycles(300);
    $display("[%0d] round %0d: %0d BIREQs to host 0 held", cycle, round,
             sf_bireqs(0) - start_count);
    tb_check(sf_bireqs(0) > start_count, $sformatf("round %0d: no BIREQ reached host 0", round));

    // New lines of the set must wait for a BI answer
    for (int n = 0; n < 6; n++) begin
      new_hosts[n] = 2 + n % (NUM_HOSTS - 2);
      host_read(new_hosts[n], sf_set_hpa(new_hosts[n], SfWays + 6 * round + n, round),
                meta_e'(1 + n % 2), new_tags[n]);
    end
    wait_cycles(400);
    for (int n = 0; n < 6; n++) begin
      tb_check(!hosts[new_hosts[n]].done[new_tags[n]],
               $sformatf("round %0d: new line %0d served while every way waited on a BI",
                         round, n));
    end
    released = cycle;
    env.bi_hold(0, 1'b0);
    for (int n = 0; n < 6; n++) begin
      sf_wait(new_hosts[n], new_tags[n], data, poison, "read of a new line in a busy set");
      tb_check(hosts[new_hosts[n]].rsp_cycle[new_tags[n]] > released,
               $sformatf("round %0d: new line %0d answered before any BI answer", round, n));
    end
    for (int k = 0; k < int'(SfWays); k++) sf_wait(1, tags[k], data, poison, "exclusive read");
    $display("[%0d] round %0d: every new line served, the last %0d cycles after the answers resumed",
             cycle, round, cycle - released);
    hosts_wait_idle();
  end
endtask

// Evictions of modified lines
task automatic test_sf_evict_dirty();
  media_all(5, 40, 10, 1'b1);
  sf_evict_setup();
  for (int round = 0; round < 3; round++) begin
    logic [DataW-1:0] owned[SfWays];
    for (int k = 0; k < int'(SfWays); k++) begin
      owned[k] = random_line();
      sf_make_modified(0, sf_set_hpa(0, k), owned[k]);
    end
    for (int n = 0; n < 6; n++) begin
      int tag;
      host_read(1 + n % (NUM_HOSTS - 1), sf_set_hpa(1 + n % (NUM_HOSTS - 1), SfWays + n),
                META_S, tag);
    end
    hosts_wait_idle();
    for (int k = 0; k < int'(SfWays); k++) begin
      sf_expect_line(2, sf_set_hpa(2, k), owned[k], "modified line after evictions");
    end
    $display("[%0d] round %0d: %0d BIREQs to host 0 so far, dirty data of every line kept",
             cycle, round, sf_bireqs(0));
  end
  hosts_wait_idle();
endtask

// Release during evictions
task automatic test_sf_sanitize_evict();
  mb_rc_e rc;
  media_all(5, 30, 0, 1'b1);
  sf_evict_setup();
  for (int k = 0; k < int'(SfWays); k++) begin
    if (k % 3 == 0) sf_make_modified(0, sf_set_hpa(0, k), random_line());
    else sf_fill(k % NUM_HOSTS, sf_set_hpa(k % NUM_HOSTS, k), k % 3 == 1);
  end
  for (int n = 0; n < 6; n++) begin
    int tag;
    host_read(1 + n % (NUM_HOSTS - 1), sf_set_hpa(1 + n % (NUM_HOSTS - 1), SfWays + n),
              meta_e'(1 + n % 2), tag);
  end
  wait_cycles(4);
  cfg_release_extent(sf_port(0) * MEDIA_EXTENTS + int'(env.shared_dpa >> EXTENT_SHIFT),
                     int'(env.shared_lines * 64 / EXTENT_BYTES), rc);
  tb_check(rc == MB_RC_OK, $sformatf("RELEASE_EXTENT returned %s", rc.name()));
  hosts_wait_idle();
  for (int e = 0; e < int'(env.shared_lines * 64 / EXTENT_BYTES); e++) begin
    cfg_wait_extent_free(sf_port(0) * MEDIA_EXTENTS + int'(env.shared_dpa >> EXTENT_SHIFT) + e);
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int k = 0; k < int'(SfWays) + 6; k++) begin
      tb_check(!hosts[h].line_state.exists(sf_set_hpa(h, k)),
               $sformatf("host %0d still caches line %0d after the sanitize", h, k));
    end
  end
  $display("[%0d] extent sanitized with evictions in flight", cycle);
endtask

// Reset during evictions
task automatic test_sf_reset_evict();
  for (int round = 0; round < 2; round++) begin
    media_all(5, 30, 0, 1'b1);
    sf_evict_setup();
    for (int k = 0; k < int'(SfWays); k++) begin
      if (k % 2 == 0) sf_make_modified(0, sf_set_hpa(0, k), random_line());
      else sf_fill(0, sf_set_hpa(0, k), 1'b0);
    end
    hosts[0].bi_delay_min = 20;
    hosts[0].bi_delay_max = 60;
    for (int n = 0; n < 8; n++) begin
      int tag;
      host_read(1 + n % (NUM_HOSTS - 1), sf_set_hpa(1 + n % (NUM_HOSTS - 1), SfWays + n),
                meta_e'(1 + n % 2), tag);
      host_write(2, sf_set_hpa(2, n), random_line(), tag);
    end
    if (round == 0) begin
      wait_cycles(30 + $urandom_range(0, 30));
      $display("[%0d] reset with %0d BIREQs sent to host 0", cycle, sf_bireqs(0));
      reset_dut();
    end else begin
      hosts_wait_idle();
    end
    hosts[0].bi_delay_min = 0;
    hosts[0].bi_delay_max = 8;
  end
endtask
