// Reads in flight

task automatic test_reads_in_flight();
  int unsigned target = (READ_BUF_SLOTS < HOME_ENTRIES) ? READ_BUF_SLOTS : HOME_ENTRIES;
  int unsigned epp = 1;

  // Point hosts at slow port 0
  media_all(40, 40, 0, 1'b1);
  media_latency(0, 400, 400);
  bring_up();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    setup_region(h, 0, 64'h4_0000_0000, 1, 256, 0, longint'(h * epp) << EXTENT_SHIFT, epp);
    hosts[h].max_in_flight = 256;
    host_mix(h, 1, 0, 0);
  end

  stream_stop = 1'b0;
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 0);
    join_none
  end
  wait_cycles(3000);
  stream_stop = 1'b1;
  wait fork;
  hosts_wait_idle();
  $display("[%0d] port 0: %0d reads, at most %0d outstanding", cycle, medias[0].ar_count,
           medias[0].reads_out_max);
  measure("reads_in_flight_per_port", $sformatf("reads=%0d", medias[0].reads_out_max),
          $sformatf(">=%0d", target), medias[0].reads_out_max >= target);
endtask
