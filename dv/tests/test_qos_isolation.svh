// Read latency isolation

// Run the light hosts
task automatic qos_light_phase(longint cycles, output int p99[MaxHosts],
                               output int samples[MaxHosts]);
  for (int h = 1; h < int'(NUM_HOSTS); h++) qr_latency[h].delete();

  // Wait for light hosts
  fork
    begin
      for (int h = 1; h < int'(NUM_HOSTS); h++) begin
        fork
          automatic int hh = h;
          qr_paced_reads(hh, 200, cycles);
        join_none
      end
      wait fork;
    end
  join
  for (int h = 1; h < int'(NUM_HOSTS); h++) begin
    p99[h] = qr_percentile(qr_latency[h], 99);
    samples[h] = qr_latency[h].size();
  end
endtask

task automatic test_qos_isolation();
  longint cycles = 4000;
  int     idle_p99[MaxHosts];
  int     idle_samples[MaxHosts];
  int     load_p99[MaxHosts];
  int     load_samples[MaxHosts];
  longint flood_start;
  longint flood_lines;

  if (NUM_HOSTS < 2) begin
    tb_fail("the isolation test needs at least two hosts");
    return;
  end
  u_watchdog.set_limit(200000);
  media_all(40, 40, 0, 1'b1);
  bring_up();
  qr_regions_one_home();
  for (int h = 0; h < int'(NUM_HOSTS); h++) hosts[h].max_in_flight = 256;

  // Light hosts alone
  $display("[%0d] light hosts alone", cycle);
  qos_light_phase(cycles, idle_p99, idle_samples);
  hosts_wait_idle();

  // Light hosts beside the flood
  $display("[%0d] light hosts beside host 0 flooding", cycle);
  stream_stop = 1'b0;
  fork
    qr_flood_reads(0);
  join_none
  wait_cycles(1000);
  flood_start = hosts[0].drs_seen;
  qos_light_phase(cycles, load_p99, load_samples);
  flood_lines = hosts[0].drs_seen - flood_start;
  stream_stop = 1'b1;
  wait fork;
  hosts_wait_idle();
  $display("[%0d] host 0 read %0d lines while the light hosts ran", cycle, flood_lines);

  // Compare the 99th percentiles
  for (int h = 1; h < int'(NUM_HOSTS); h++) begin
    real ratio = (idle_p99[h] == 0) ? 99.0 : real'(load_p99[h]) / real'(idle_p99[h]);
    $display("[%0d] host %0d: p99 %0d cycles alone (%0d reads), %0d beside the flood (%0d reads)",
             cycle, h, idle_p99[h], idle_samples[h], load_p99[h], load_samples[h]);
    measure($sformatf("isolation_p99_ratio_host%0d", h),
            $sformatf("ratio=%0.2f (p99 %0d/%0d cycles)", ratio, load_p99[h], idle_p99[h]),
            "<=1.50", ratio <= 1.5);
  end
endtask
