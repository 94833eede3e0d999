// Reset in mid-traffic

task automatic test_reset_traffic();
  for (int round = 0; round < 2; round++) begin
    longint           release_cycle;
    longint           apb_done;
    logic [31:0]      value;
    logic [DataW-1:0] data;
    bit               slverr;
    bit               poison;
    bit               ok;
    host_req_t        probe;

    // Cut mixed traffic
    media_all(1, 60, 10, 1'b1);
    setup_default();
    stream_stop = 1'b0;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      hosts[h].max_in_flight = 128;
      host_mix(h, 2, 1, 1);
      fork
        automatic int hh = h;
        host_stream(hh, 0);
      join_none
    end
    wait_cycles($urandom_range(300, 2000));
    $display("[%0d] reset %0d under traffic", cycle, round);
    fork
      reset_dut();
    join_none

    // Queue a read per host
    @(negedge rst_n);
    stream_stop = 1'b1;
    @(posedge rst_n);
    release_cycle = cycle;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      probe.opcode = OP_RD;
      probe.meta = META_NC;
      probe.addr = hpa_line_t'(64'h4_0000_0000 >> LineOffsetW);
      probe.tag = TagW'(h + 1);
      probe.mask = '0;
      probe.data = '0;
      hosts[h].claim_tag(h + 1);
      hosts[h].push(probe, 1'b1, 1'b0);
    end

    // Read ID at once
    cfg_read_status(RegId, value, slverr);
    apb_done = cycle;
    tb_check(!slverr && value == 32'h4C50_4D43,
             $sformatf("ID read right after reset returned 0x%08x slverr %0d", value, slverr));
    tb_check(apb_done - release_cycle >= 3,
             $sformatf("APB transfer completed %0d cycles after rst_n rose, before the third",
                       apb_done - release_cycle));

    // Probes miss in decode
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      host_wait(h, h + 1, data, poison, ok);
      tb_check(ok && poison && data === '0,
               $sformatf("host %0d: first read after reset not a decode miss", h));
      tb_check(hosts[h].sent_cycle[h + 1] >= release_cycle,
               $sformatf("host %0d: probe sent before reset ended", h));
      $display("[%0d] host %0d: first request sent %0d cycles after rst_n rose", cycle, h,
               hosts[h].sent_cycle[h + 1] - release_cycle);
    end
    stream_stop = 1'b0;
  end

  // Second reset during zeroing
  wait_cycles($urandom_range(200, 1500));
  reset_dut();
  media_all(1, 40, 0, 1'b1);
  setup_default();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 800);
    join_none
  end
  wait fork;
  hosts_wait_idle();
  $display("[%0d] traffic after the last reset done", cycle);
endtask
