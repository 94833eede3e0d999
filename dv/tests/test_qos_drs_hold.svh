// DRS credit hold

task automatic test_qos_drs_hold();
  longint          interval = 1000;
  int              intervals = 6;
  longint unsigned last[MaxHosts];
  longint unsigned done_reads[MaxHosts];
  int              stalled = 0;

  if (NUM_HOSTS < 2) begin
    tb_fail("the DRS hold test needs at least two hosts");
    return;
  end
  u_watchdog.set_limit(200000);
  hosts[0].withhold_pct = 100;
  media_all(20, 60, 0, 1'b1);
  setup_default();

  // Flood and full-rate reads
  stream_stop = 1'b0;
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      if (hh == 0) qr_flood_reads(0);
      else begin
        hosts[hh].max_in_flight = 128;
        host_mix(hh, 1, 0, 0);
        host_stream(hh, 0);
      end
    join_none
  end
  wait_cycles(500);
  $display("[%0d] host 0 has %0d reads outstanding and %0d answered", cycle,
           hosts[0].in_flight, hosts[0].drs_seen);

  // Other hosts progress
  for (int h = 1; h < int'(NUM_HOSTS); h++) begin
    last[h] = hosts[h].drs_seen;
    done_reads[h] = 0;
  end
  for (int i = 0; i < intervals; i++) begin
    wait_cycles(int'(interval));
    for (int h = 1; h < int'(NUM_HOSTS); h++) begin
      longint unsigned now_seen = hosts[h].drs_seen;
      if (now_seen == last[h]) begin
        stalled++;
        tb_fail($sformatf("host %0d: no read completed in cycles %0d to %0d while host 0 held its DRS credits",
                          h, cycle - interval, cycle));
      end
      done_reads[h] += now_seen - last[h];
      last[h] = now_seen;
    end
  end
  for (int h = 1; h < int'(NUM_HOSTS); h++) begin
    $display("[%0d] host %0d: %0d reads in %0d cycles beside host 0", cycle, h, done_reads[h],
             interval * intervals);
  end
  $display("[%0d] host 0: %0d reads outstanding, %0d answered", cycle, hosts[0].in_flight,
           hosts[0].drs_seen);
  tb_check(hosts[0].drs_seen == 0,
           $sformatf("host 0 got %0d DRS without returning a credit", hosts[0].drs_seen));

  // Return credits and drain
  stream_stop = 1'b1;
  wait fork;
  hosts[0].withhold_pct = 0;
  hosts_wait_idle(200000);
endtask
