// Forwarded reads with DRS held

task automatic test_qos_drs_forward();
  longint unsigned shared_base = 64'h4_0000_0000;
  longint unsigned private_base = 64'h8_0000_0000;
  longint unsigned last;
  int              stalled = 0;
  int              pairs = 0;

  if (NUM_HOSTS < 2) begin
    tb_fail("the forwarded DRS hold test needs two hosts");
    return;
  end
  u_watchdog.set_limit(200000);
  hosts[0].withhold_pct = 100;
  hosts[0].max_in_flight = 1024;
  media_all(200, 200, 0, 1'b1);
  bring_up();

  // Shared and private regions
  setup_region(0, 0, shared_base, 1, 256, 0, 0, 2, 1'b1, 8'b11);
  begin
    int unsigned targets[MaxWays];
    dec_status_e status;
    foreach (targets[i]) targets[i] = 0;
    cfg_commit_decoder(1, 0, shared_base, 2 * EXTENT_BYTES, 0, WAYS_1, GRAN_256B, targets, 1'b0,
                       status);
    tb_check(status == DEC_ST_OK, $sformatf("shared commit for host 1 returned %s",
                                            status.name()));
    dec_info[1][0] = dec_info[0][0];
  end
  setup_region(1, 1, private_base, 1, 256, 0, longint'(4) << EXTENT_SHIFT, 2);
  hosts[1].region_base.delete();
  hosts[1].region_lines.delete();
  hosts[1].region_base.push_back(private_base >> LineOffsetW);
  hosts[1].region_lines.push_back((2 * EXTENT_BYTES) >> LineOffsetW);
  hosts[1].max_in_flight = 512;

  // Host 1 writes shared lines that host 0 reads right behind, while host 1 also reads
  // its private region
  stream_stop = 1'b0;
  fork
    begin
      host_mix(1, 1, 0, 0);
      host_stream(1, 0);
    end
    begin
      for (int i = 0; i < 96 && !stream_stop; i++) begin
        hpa_line_t line = hpa_line_t'((shared_base >> LineOffsetW) + i);
        int        tag;
        host_write(1, line, random_line(), tag);
        wait_cycles(12);
        host_read(0, line, META_NC, tag);
        pairs++;
        wait_cycles(4);
      end
    end
  join_none

  // Private reads progress
  wait_cycles(300);
  last = hosts[1].drs_seen;
  for (int i = 0; i < 6; i++) begin
    wait_cycles(1000);
    if (hosts[1].drs_seen == last) begin
      stalled++;
      tb_fail($sformatf("host 1: no read completed in cycles %0d to %0d while host 0 held its DRS credits",
                        cycle - 1000, cycle));
    end
    $display("[%0d] host 1: %0d reads answered, %0d in flight; %0d write-read pairs sent",
             cycle, hosts[1].drs_seen - last, hosts[1].in_flight, pairs);
    last = hosts[1].drs_seen;
  end

  // Return credits and drain
  stream_stop = 1'b1;
  hosts[0].withhold_pct = 0;
  wait fork;
  hosts_wait_idle(200000);
endtask
