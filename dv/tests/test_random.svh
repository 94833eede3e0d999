// Random traffic

task automatic test_random();
  int unsigned ops = 1500;
  void'($value$plusargs("OPS=%d", ops));

  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    host_credits(h, $urandom_range(1, 64), $urandom_range(1, 64), $urandom_range(1, 64));
    hosts[h].withhold_pct = $urandom_range(0, 20);
    hosts[h].max_in_flight = $urandom_range(64, 512);
    hosts[h].pool_size = $urandom_range(0, 1) ? NumTags : $urandom_range(64, NumTags);
    $display("host %0d: NDR %0d DRS %0d BIREQ %0d credits, %0d%% withheld, %0d in flight, %0d tags",
             h, hosts[h].ndr_credits, hosts[h].drs_credits, hosts[h].bireq_credits,
             hosts[h].withhold_pct, hosts[h].max_in_flight, hosts[h].pool_size);
  end
  reset_dut();
  for (int m = 0; m < int'(NUM_MEDIA); m++) begin
    int unsigned lat = $urandom_range(1, 60);
    media_latency(m, lat, lat + $urandom_range(0, 60));
    media_stall(m, $urandom_range(0, 20), $urandom_range(0, 20), $urandom_range(0, 20),
                $urandom_range(0, 20), $urandom_range(0, 20));
    medias[m].reorder = $urandom_range(0, 3) != 0;
    $display("media %0d: latency %0d to %0d, reorder %0d", m, medias[m].lat_min,
             medias[m].lat_max, medias[m].reorder);
  end
  setup_default();

  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    host_mix(h, $urandom_range(1, 4), $urandom_range(0, 2), $urandom_range(0, 2));
    $display("host %0d: mix %0d reads, %0d writes, %0d partial writes", h,
             hosts[h].read_weight, hosts[h].write_weight, hosts[h].partial_weight);
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, ops);
    join_none
  end
  wait fork;
  hosts_wait_idle();
  $display("[%0d] random streams done", cycle);
endtask
