// Dirty reads with DRS held

  bit sf_fills_stop;
  int sf_withhold_sent;

  // Run host 1's traffic
  task automatic sf_withhold_phase(bit reader, longint unsigned first_line, int unsigned lines,
                                   longint cycles, output longint unsigned reads,
                                   output longint unsigned writes, output int idle_intervals);
    longint unsigned drs_start;
    longint unsigned ndr_start;
    longint unsigned last;
    sf_fills_stop = 1'b0;
    sf_withhold_sent = 0;
    idle_intervals = 0;
    stream_stop = 1'b0;
    fork
      host_stream(1, 0);
      begin
        for (int i = 0; i < int'(lines) && !sf_fills_stop; i += 8) begin
          int tags[8];

          // Take eight lines exclusive
          for (int k = 0; k < 8; k++) begin
            host_issue(1, OP_RD, META_E, sf_line(1, 0, first_line + longint'(i + k)), '0, '0,
                       1'b1, tags[k]);
          end
          for (int k = 0; k < 8; k++) begin
            hpa_line_t        addr = sf_line(1, 0, first_line + longint'(i + k));
            logic [DataW-1:0] data;
            bit               poison;
            sf_wait(1, tags[k], data, poison, "exclusive fill");
            if (hosts[1].line_state.exists(addr)) begin
              hosts[1].line_data[addr] = random_line();
              hosts[1].line_dirty[addr] = '1;
              hosts[1].line_state[addr] = LINE_M;
            end
          end

          // Host 0 reads through BIs
          if (reader) begin
            for (int k = 0; k < 8; k++) begin
              int tag;
              host_read(0, sf_line(0, 0, first_line + longint'(i + k)), META_NC, tag);
              sf_withhold_sent++;
            end
          end
          wait_cycles(8);
        end
      end
    join_none

    // Count host 1's transfers
    wait_cycles(500);
    drs_start = hosts[1].drs_seen;
    ndr_start = hosts[1].ndr_seen;
    last = drs_start;
    for (longint c = 0; c < cycles; c += 1000) begin
      wait_cycles(1000);
      if (hosts[1].drs_seen == last) begin
        idle_intervals++;
        tb_fail($sformatf("host 1: no read completed in cycles %0d to %0d", cycle - 1000, cycle));
      end
      $display("[%0d] host 1: %0d reads answered, %0d in flight; host 0 sent %0d reads, %0d answered",
               cycle, hosts[1].drs_seen - last, hosts[1].in_flight, sf_withhold_sent, hosts[0].drs_seen);
      last = hosts[1].drs_seen;
    end
    reads = hosts[1].drs_seen - drs_start;
    writes = hosts[1].ndr_seen - ndr_start;
    sf_fills_stop = 1'b1;
    stream_stop = 1'b1;
  endtask

task automatic test_sf_drs_withhold();
  longint unsigned private_base = 64'h8_0000_0000;
  longint          cycles = 4000;
  int unsigned     lines = 256;
  longint unsigned idle_reads;
  longint unsigned idle_writes;
  longint unsigned load_reads;
  longint unsigned load_writes;
  int              idle_intervals;
  real             read_ratio;
  real             write_ratio;

  if (NUM_HOSTS < 2) begin
    tb_fail("the withheld DRS test needs two hosts");
    return;
  end
  u_watchdog.set_limit(300000);
  hosts[0].withhold_pct = 100;
  hosts[0].max_in_flight = 1024;
  hosts[1].max_in_flight = 32;
  media_all(40, 40, 0, 1'b1);

  // Shared extents on port 0
  sf_setup(1, 2);
  setup_region(1, 0, private_base, 1, 256, 0, 0, 2, 1'b0, '0);
  host_mix(1, 2, 1, 0);

  // Alone, then beside reads
  $display("[%0d] host 1 alone", cycle);
  sf_withhold_phase(1'b0, 0, lines, cycles, idle_reads, idle_writes, idle_intervals);
  wait fork;
  hosts_wait_idle();
  $display("[%0d] host 1 beside host 0, which returns no DRS credit", cycle);
  sf_withhold_phase(1'b1, lines, lines, cycles, load_reads, load_writes, idle_intervals);
  $display("[%0d] host 1: %0d reads and %0d writes alone, %0d and %0d beside host 0; host 0 has %0d reads open",
           cycle, idle_reads, idle_writes, load_reads, load_writes, hosts[0].in_flight);

  // The isolation rule allows 1.5 times the latency, so at a fixed number of requests
  // in flight host 1 keeps at least 1 / 1.5 of its throughput
  read_ratio = (idle_reads == 0) ? 0.0 : real'(load_reads) / real'(idle_reads);
  write_ratio = (idle_writes == 0) ? 0.0 : real'(load_writes) / real'(idle_writes);
  measure("sf_withhold_read_ratio", $sformatf("ratio=%0.2f (%0d/%0d reads)", read_ratio,
                                               load_reads, idle_reads), ">=0.67",
          read_ratio >= 1.0 / 1.5);
  measure("sf_withhold_write_ratio", $sformatf("ratio=%0.2f (%0d/%0d writes)", write_ratio,
                                                load_writes, idle_writes), ">=0.67",
          write_ratio >= 1.0 / 1.5);

  // Return host 0's credits
  hosts[0].withhold_pct = 0;
  wait fork;
  hosts_wait_idle(200000);
  $display("[%0d] host 0: %0d reads answered, %0d dirty answers from host 1", cycle,
           hosts[0].drs_seen, hosts[1].birsp_dirty_count);
endtask
