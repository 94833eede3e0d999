// Load levels

  // Thresholds for levels 1 to 3 that put a home at exactly one level under light traffic.
  // A threshold of 0 is always reached, and 255 needs nearly every entry in use.
  function automatic logic [31:0] qos_level_thresholds(int unsigned level);
    logic [31:0] value = 32'h0;
    for (int n = 1; n <= 3; n++) value[8*(n-1)+:8] = (n <= int'(level)) ? 8'd0 : 8'd255;
    return value;
  endfunction

  // One level round
  task automatic qos_level_round(input int h, input int count, input int unsigned level,
                                 input string what);
    int               tags[$];
    int               tag;
    bit               ok;
    bit               poison;
    logic [DataW-1:0] data;
    longint unsigned  seen[2][4];

    qr_level_clear();
    for (int i = 0; i < count; i++) begin
      hpa_line_t addr = hosts[h].random_addr();
      if (i % 2 == 0) host_read(h, addr, META_NC, tag);
      else host_write(h, addr, random_line(), tag);
      tags.push_back(tag);
    end
    foreach (tags[i]) host_wait(h, tags[i], data, poison, ok);
    seen = qr_level_count[h];
    for (int c = 0; c < 2; c++) begin
      longint unsigned total = 0;
      for (int l = 0; l < 4; l++) total += seen[c][l];
      tb_check(total != 0 && seen[c][level] == total,
               $sformatf("%s: host %0d %s levels 0..3 seen %0d %0d %0d %0d, expected all at %0d",
                         what, h, c == 0 ? "NDR" : "DRS", seen[c][0], seen[c][1], seen[c][2],
                         seen[c][3], level));
    end
    $display("[%0d] %s: level %0d on %0d NDR and %0d DRS of host %0d", cycle, what, level,
             seen[0][level], seen[1][level], h);
  endtask

  task automatic test_qos_level();
    u_watchdog.set_limit(150000);
    media_all(20, 40, 0, 1'b1);
    setup_default();

    // Idle device with reset settings
    for (int h = 0; h < int'(NUM_HOSTS); h++) qos_level_round(h, 4, 0, "reset thresholds");

    // Home levels
    for (int level = 0; level < 4; level++) begin
      cfg_write(RegLevelTracker, qos_level_thresholds(level));
      cfg_write(RegLevelQueue, 32'h00FF_FFFF);
      wait_cycles(4);
      qos_level_round(level % int'(NUM_HOSTS), 8, level, "tracker thresholds");
      cfg_write(RegLevelTracker, 32'h00FF_FFFF);
      cfg_write(RegLevelQueue, qos_level_thresholds(level));
      wait_cycles(4);
      qos_level_round((level + 1) % int'(NUM_HOSTS), 8, level, "queue thresholds");
    end

    // Regulator levels: with rate 0 and a bucket of one line, k requests leave k - 1
    // credits owed, which fixes the level of their responses
    if (FEATURE_QOS_REG) begin
      int counts[4] = '{2, REQ_CREDITS / 4 + 1, REQ_CREDITS / 2 + 1, (3 * REQ_CREDITS) / 4 + 1};
      cfg_write(RegLevelTracker, 32'h00FF_FFFF);
      cfg_write(RegLevelQueue, 32'h00FF_FFFF);
      for (int level = 0; level < 4; level++) begin
        int h = level % int'(NUM_HOSTS);
        qos_regulate(h, 32'h0, 1);
        wait_cycles(4);
        qos_level_round(h, counts[level], level,
                        $sformatf("regulator, %0d requests at rate 0", counts[level]));
        qos_unregulate(h);
        wait_cycles(REQ_CREDITS + 8);
      end

      // Larger level carried
      cfg_write(RegLevelTracker, qos_level_thresholds(1));
      qos_regulate(0, 32'h0, 1);
      wait_cycles(4);
      qos_level_round(0, counts[2], 2, "home level 1 under regulator level 2");
      qos_unregulate(0);
      wait_cycles(REQ_CREDITS + 8);
      cfg_write(RegLevelTracker, qos_level_thresholds(3));
      qos_regulate(0, 32'h0, 1);
      wait_cycles(4);
      qos_level_round(0, counts[1], 3, "home level 3 over regulator level 1");
      qos_unregulate(0);
      wait_cycles(REQ_CREDITS + 8);
    end else begin
      $display("[%0d] regulator levels not checked: this build has no regulators", cycle);
    end
    cfg_write(RegLevelTracker, 32'h00E0_C080);
    cfg_write(RegLevelQueue, 32'h00E0_C080);
  endtask
