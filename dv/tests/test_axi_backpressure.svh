// Backpressure on every channel

task automatic test_axi_backpressure();
  // Small withheld response credits
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    host_credits(h, $urandom_range(1, 4), $urandom_range(1, 4), $urandom_range(1, 4));
    hosts[h].withhold_pct = 30;
    hosts[h].stall_pct = 10;
    hosts[h].max_in_flight = 128;
  end
  reset_dut();

  // Stall every AXI channel
  setup_default();
  for (int m = 0; m < int'(NUM_MEDIA); m++) begin
    media_latency(m, 1, 80);
    media_stall(m, $urandom_range(20, 60), $urandom_range(20, 60), $urandom_range(20, 60),
                $urandom_range(20, 60), $urandom_range(20, 60));
    medias[m].reorder = 1'b1;
  end

  for (int h = 0; h < int'(NUM_HOSTS); h++) host_mix(h, 3, 2, 1);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 800);
    join_none
  end
  wait fork;
  hosts_wait_idle();
  $display("[%0d] streams under backpressure done", cycle);

  // Stall one channel at a time
  for (int channel = 0; channel < 5; channel++) begin
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      media_stall(m, channel == 0 ? 90 : 0, channel == 1 ? 90 : 0, channel == 2 ? 90 : 0,
                  channel == 3 ? 90 : 0, channel == 4 ? 90 : 0);
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      fork
        automatic int hh = h;
        host_stream(hh, 200);
      join_none
    end
    wait fork;
    hosts_wait_idle();
    $display("[%0d] channel %0d stalled 90%% done", cycle, channel);
  end
endtask
