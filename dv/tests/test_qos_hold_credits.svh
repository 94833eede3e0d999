// Held response credits

task automatic test_qos_hold_credits();
  int          flow = int'(NUM_HOSTS) - 1;
  longint      cycles = 3000;
  int unsigned limit = qh_limit(QhDepth);
  qh_flow_t    alone;
  qh_flow_t    beside;

  if (NUM_HOSTS < 2) begin
    tb_fail("the credit hold test needs at least two hosts");
    return;
  end
  u_watchdog.set_limit(200000);
  media_all(QhLatency, QhLatency, 0, 1'b1);
  setup_default();
  for (int h = 0; h < flow; h++) hosts[h].max_in_flight = 1024;

  // The last host alone
  $display("[%0d] host %0d alone, %0d requests in flight, wait limit %0d cycles", cycle, flow,
           QhDepth, limit);
  qh_flow(flow, cycles, QhDepth, limit, "alone", alone);
  hosts_wait_idle();

  // Others hold their credits
  $display("[%0d] hosts 0 to %0d hold back their NDR and DRS credits", cycle, flow - 1);
  stream_stop = 1'b0;
  for (int h = 0; h < flow; h++) begin
    qh_hold(h, 1'b1);
    fork
      automatic int hh = h;
      qh_backlog(hh);
    join_none
  end
  qh_wait_stuck(0, flow - 1, 20000);

  // The last host beside them
  $display("[%0d] host %0d beside the held credits", cycle, flow);
  qh_flow(flow, cycles, QhDepth, limit, "beside the held credits", beside);
  qh_print_rate(flow, cycles, alone, beside);

  // Credits back, tags complete
  $display("[%0d] credits returned", cycle);
  stream_stop = 1'b1;
  for (int h = 0; h < flow; h++) qh_hold(h, 1'b0);
  wait fork;
  hosts_wait_idle(200000);
  qh_check_no_poison();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    $display("[%0d] host %0d: %0d requests issued, %0d NDR and %0d DRS", cycle, h,
             hosts[h].issued, hosts[h].ndr_seen, hosts[h].drs_seen);
    tb_check(hosts[h].ndr_seen + hosts[h].drs_seen == hosts[h].issued,
             $sformatf("host %0d: %0d responses to %0d requests", h,
                       hosts[h].ndr_seen + hosts[h].drs_seen, hosts[h].issued));
  end
endtask
