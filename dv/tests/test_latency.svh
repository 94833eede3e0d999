// Uncontended read latency

task automatic test_latency();
  int          ar_max = 0;
  int          ar_min = 1000;
  int          drs_max = 0;
  int          drs_min = 1000;
  int unsigned samples = 0;

  media_all(40, 40, 0, 1'b0);
  setup_default();
  wait_cycles(100);

  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int i = 0; i < 16; i++) begin
      hpa_line_t        addr = hosts[h].random_addr();
      int               port;
      longint unsigned  local_addr;
      int               tag;
      logic [DataW-1:0] data;
      bit               poison;
      bit               ok;
      int               to_ar;
      int               to_drs;

      void'(decode_hpa(h, longint'(addr) << LineOffsetW, port, local_addr));
      medias[port].first_ar_valid_cycle = -1;
      host_read(h, addr, meta_e'(i % 3), tag);
      host_wait(h, tag, data, poison, ok);
      if (!ok || medias[port].first_ar_valid_cycle < 0 ||
          medias[port].last_ar_line != longint'(local_addr >> LineOffsetW)) begin
        tb_fail($sformatf("host %0d: read of HPA 0x%0x did not reach port %0d line 0x%0x", h,
                          longint'(addr) << LineOffsetW, port, local_addr >> LineOffsetW));
        continue;
      end
      to_ar = int'(medias[port].first_ar_valid_cycle - hosts[h].sent_cycle[tag]);
      to_drs = int'(hosts[h].rsp_cycle[tag] - medias[port].last_r_cycle);
      if (to_ar > ar_max) ar_max = to_ar;
      if (to_ar < ar_min) ar_min = to_ar;
      if (to_drs > drs_max) drs_max = to_drs;
      if (to_drs < drs_min) drs_min = to_drs;
      samples++;
      wait_cycles(20);
    end
  end
  $display("[%0d] %0d reads: request to AR %0d to %0d cycles, R to DRS %0d to %0d cycles",
           cycle, samples, ar_min, ar_max, drs_min, drs_max);
  measure("read_latency_req_to_ar", $sformatf("cycles=%0d", ar_max), "<=8", ar_max <= 8);
  measure("read_latency_r_to_drs", $sformatf("cycles=%0d", drs_max), "<=5", drs_max <= 5);

  // Conflict-free shared reads
  if (FEATURE_SF) begin
    int shared_max = 0;
    int shared_min = 1000;
    env.setup_shared(default_ways(), 1, (MaxHosts'(1) << NUM_HOSTS) - 1);
    wait_cycles(100);
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      for (int i = 0; i < 16; i++) begin
        hpa_line_t        addr = env.shared_line(h, i % default_ways(), longint'(h * 16 + i));
        int               port;
        longint unsigned  local_addr;
        int               tag;
        logic [DataW-1:0] data;
        bit               poison;
        bit               ok;
        int               to_ar;
        void'(decode_hpa(h, longint'(addr) << LineOffsetW, port, local_addr));
        medias[port].first_ar_valid_cycle = -1;
        host_issue(h, OP_RD, meta_e'(i % 3), addr, '0, '0, 1'b0, tag);
        host_wait(h, tag, data, poison, ok);
        if (!ok || medias[port].first_ar_valid_cycle < 0 ||
            medias[port].last_ar_line != longint'(local_addr >> LineOffsetW)) begin
          tb_fail($sformatf("host %0d: shared read of HPA 0x%0x did not reach port %0d", h,
                            longint'(addr) << LineOffsetW, port));
          continue;
        end
        to_ar = int'(medias[port].first_ar_valid_cycle - hosts[h].sent_cycle[tag]);
        if (to_ar > shared_max) shared_max = to_ar;
        if (to_ar < shared_min) shared_min = to_ar;
        wait_cycles(20);
      end
    end
    $display("[%0d] conflict-free shared reads: request to AR %0d to %0d cycles, private %0d",
             cycle, shared_min, shared_max, ar_max);
    measure("shared_read_added_latency", $sformatf("cycles=%0d", shared_max - ar_max), "<=2",
            shared_max - ar_max <= 2);
  end
endtask
