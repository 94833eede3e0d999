// Read throughput

// Full-rate 8-way reads
task automatic throughput_run(string name, int unsigned reads, int unsigned writes,
                              real target);
  longint unsigned window = 20000;
  longint unsigned drs_start;
  longint unsigned ndr_start;
  longint unsigned host_start[MaxHosts];
  longint unsigned lines;
  real             rate;

  if (NUM_HOSTS != 4 || NUM_MEDIA != 8) begin
    tb_fail("the throughput figures are defined for 4 hosts and 8 media ports");
    return;
  end
  media_all(40, 40, 0, 1'b1);
  bring_up();
  setup_private(8, 256, default_extents());
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hosts[h].max_in_flight = 256;
    host_mix(h, reads, writes, 0);
  end

  // Warm up and count
  stream_stop = 1'b0;
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 0);
    join_none
  end
  wait_cycles(2000);
  drs_start = mon_drs_count;
  ndr_start = mon_ndr_count;
  for (int h = 0; h < int'(NUM_HOSTS); h++) host_start[h] = hosts[h].drs_seen + hosts[h].ndr_seen;
  wait_cycles(window);
  lines = (mon_drs_count - drs_start) + (mon_ndr_count - ndr_start);
  rate = real'(lines) / real'(window);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    $display("[%0d] host %0d: %0d lines in %0d cycles", cycle, h,
             hosts[h].drs_seen + hosts[h].ndr_seen - host_start[h], window);
  end
  measure(name, $sformatf("lines_per_cycle=%0.2f", rate), $sformatf(">=%0.1f", target),
          rate >= target);
  stream_stop = 1'b1;
  wait fork;
  hosts_wait_idle();
endtask

task automatic test_perf_read();
  u_watchdog.set_limit(200000);
  throughput_run("read_throughput", 1, 0, 3.6);
endtask

task automatic test_perf_mix();
  u_watchdog.set_limit(200000);
  throughput_run("mixed_throughput", 2, 1, 3.2);
endtask
