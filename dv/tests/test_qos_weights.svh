// Dispatch weight shares

// Measure read shares
task automatic qos_weight_phase(int unsigned weights[MaxHosts], longint window, real tolerance);
  longint unsigned start[MaxHosts];
  longint unsigned lines[MaxHosts];
  longint unsigned total = 0;
  int unsigned     weight_sum = 0;
  string           text = "";

  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    cfg_write(RegWeightBase + 16'(4 * h), weights[h]);
    weight_sum += (weights[h] == 0) ? 1 : weights[h];
  end

  // Share the tracker entries beyond four per host in proportion to the weights, so that
  // every host keeps reads queued at dispatch whatever its share of the port
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    int unsigned entries = home_entries(TRACKER_ENTRIES, NUM_MEDIA);
    int unsigned weight = (weights[h] == 0) ? 1 : weights[h];
    cfg_write(RegTrackerQuota + 16'(4 * h),
              32'(4 + (entries - 4 * NUM_HOSTS) * weight / weight_sum));
  end
  wait_cycles(2000);
  for (int h = 0; h < int'(NUM_HOSTS); h++) start[h] = hosts[h].drs_seen;
  wait_cycles(int'(window));
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    lines[h] = hosts[h].drs_seen - start[h];
    total += lines[h];
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    int unsigned weight = (weights[h] == 0) ? 1 : weights[h];
    real         expected = real'(weight) / real'(weight_sum);
    real         share = (total == 0) ? 0.0 : real'(lines[h]) / real'(total);
    real         error = (share - expected) / expected;
    if (error < 0.0) error = -error;
    $display("[%0d] host %0d: weight %0d, %0d lines, share %0.3f, expected %0.3f", cycle, h,
             weights[h], lines[h], share, expected);
    text = {text, $sformatf(" %0d:%0.3f/%0.3f", h, share, expected)};
    tb_check(error <= tolerance,
             $sformatf("host %0d: share %0.3f is more than %0.0f%% from %0.3f for weight %0d", h,
                       share, tolerance * 100.0, expected, weights[h]));
  end
  $display("[%0d] shares (seen/expected):%s, %0.3f lines per cycle", cycle, text,
           real'(total) / real'(window));
endtask

task automatic test_qos_weights();
  int unsigned set_a[MaxHosts] = '{1, 2, 4, 8, 1, 1, 1, 1};
  int unsigned set_b[MaxHosts] = '{0, 3, 1, 15, 1, 1, 1, 1};
  int unsigned set_c[MaxHosts] = '{1, 1, 1, 1, 1, 1, 1, 1};

  u_watchdog.set_limit(200000);
  media_all(20, 20, 0, 1'b1);
  media_stall(0, 0, 0, 0, 50, 0);
  bring_up();
  qr_regions_one_home();

  stream_stop = 1'b0;
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      qr_flood_reads(hh);
    join_none
  end
  $display("[%0d] weights 1, 2, 4, 8", cycle);
  qos_weight_phase(set_a, 6000, 0.05);
  $display("[%0d] weights 0, 3, 1, 15", cycle);
  qos_weight_phase(set_b, 6000, 0.05);
  $display("[%0d] equal weights", cycle);
  qos_weight_phase(set_c, 4000, 0.05);
  stream_stop = 1'b1;
  wait fork;
  hosts_wait_idle();
endtask
