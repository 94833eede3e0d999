// One stalled home

task automatic test_home_stall();
  int unsigned stalled_reads = 0;
  int unsigned blocked_after = 0;
  int          tags[$];
  int          tag;
  int          ways;

  media_all(40, 40, 0, 1'b1);
  setup_default();
  hosts[0].max_in_flight = 1024;
  ways = int'(dec_info[0][0].ways);
  if (ways < 2) begin
    tb_fail("the home stall case needs at least two ways");
    return;
  end

  // Stall the way 0 port
  medias[dec_info[0][0].targets[0]].freeze_ar = 1'b1;
  host_read(0, line_at(0, 0, 0, 0), META_NC, tag);
  stalled_reads++;
  for (int i = 0; i < 32; i++) begin
    host_read(0, line_at(0, 0, 1 + i % (ways - 1), 1 + i), META_NC, tag);
    tags.push_back(tag);
  end
  wait_cycles(400);
  foreach (tags[i]) begin
    tb_check(hosts[0].done[tags[i]],
             $sformatf("read %0d to a free home not answered while another home stalled", i));
  end
  $display("[%0d] reads to free homes finished beside a stalled home", cycle);

  // Fill the stalled home
  for (int n = 0; n < 256 && blocked_after == 0; n++) begin
    int probe;
    host_read(0, line_at(0, 0, 0, 1 + n), META_NC, tag);
    stalled_reads++;
    host_read(0, line_at(0, 0, 1, 100 + n), META_NC, probe);
    wait_cycles(150);
    if (!hosts[0].done[probe]) blocked_after = stalled_reads;
  end
  $display("MEASURE home_stall_blocking stalled_reads_before_block=%0d xbar_depth=%0d home_entries=%0d target=none",
           blocked_after, XBAR_DEPTH, HOME_ENTRIES);

  // Release and drain
  medias[dec_info[0][0].targets[0]].freeze_ar = 1'b0;
  hosts_wait_idle();

  // Random reads with a stall
  begin
    longint unsigned free_lines;
    longint unsigned stall_lines;
    longint unsigned start;
    host_mix(0, 1, 0, 0);
    hosts[0].max_in_flight = 256;
    for (int run = 0; run < 2; run++) begin
      stream_stop = 1'b0;
      fork
        host_stream(0, 0);
      join_none
      wait_cycles(500);
      start = hosts[0].drs_seen;
      for (int w = 0; w < 25; w++) begin
        if (run == 1) medias[dec_info[0][0].targets[0]].freeze_ar = 1'b1;
        wait_cycles(27);
        medias[dec_info[0][0].targets[0]].freeze_ar = 1'b0;
        wait_cycles(173);
      end
      if (run == 0) free_lines = hosts[0].drs_seen - start;
      else stall_lines = hosts[0].drs_seen - start;
      stream_stop = 1'b1;
      wait fork;
      hosts_wait_idle();
    end
    $display("MEASURE home_stall_throughput host0_lines_per_cycle free=%0.2f stalled_27_of_200=%0.2f target=none",
             real'(free_lines) / 5000.0, real'(stall_lines) / 5000.0);
  end
endtask
