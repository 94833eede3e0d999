// Held credits on shared lines

task automatic test_qos_shared_hold();
  int unsigned         ways = default_ways();
  int unsigned         depth = QhDepth - 2;
  int unsigned         limit = qh_limit(depth);
  longint              cycles = 3000;
  int                  sharer = int'(NUM_HOSTS) - 1;
  logic [MaxHosts-1:0] mask = MaxHosts'(3) | (MaxHosts'(1) << sharer);
  int                  tags[$];
  int                  shared_tags[$];
  longint              shared_queued[$];
  qh_flow_t            alone[MaxHosts];
  qh_flow_t            beside[MaxHosts];
  int                  waiting = 0;
  int                  longest = 0;

  if (NUM_HOSTS < 4) begin
    tb_fail("the shared hold test needs four hosts");
    return;
  end
  u_watchdog.set_limit(200000);

  // Two response credits each
  for (int h = 0; h < 2; h++) host_credits(h, 2, 2, 2);
  reset_dut();
  media_all(QhLatency, QhLatency, 0, 1'b1);
  setup_default();
  env.setup_shared(ways, 1, mask);
  for (int h = 0; h < int'(NUM_HOSTS); h++) hosts[h].max_in_flight = 1024;

  // Take lines modified and shared
  if (FEATURE_SF) begin
    for (int unsigned p = 0; p < ways; p++) begin
      int tag;
      host_fill(0, sf_line(0, p, 0), 1'b1, tag);
      tags.push_back(tag);
      host_fill(1, sf_line(1, p, 2), 1'b0, tag);
      tags.push_back(tag);
    end
    foreach (tags[i]) begin
      logic [DataW-1:0] data;
      bit               poison;
      sf_wait(i % 2, tags[i], data, poison, "fill of a shared line");
    end
    for (int unsigned p = 0; p < ways; p++) begin
      void'(host_cache_write(0, sf_line(0, p, 0), random_line(), '1));
    end
    $display("[%0d] host 0 holds %0d shared lines modified and host 1 %0d shared", cycle, ways,
             ways);
  end

  // Hosts 2 and 3 alone
  $display("[%0d] hosts 2 and 3 alone, %0d requests in flight each, wait limit %0d cycles",
           cycle, depth, limit);
  fork
    qh_flow(2, cycles, depth, limit, "alone", alone[2]);
    qh_flow(3, cycles, depth, limit, "alone", alone[3]);
  join
  hosts_wait_idle();

  // Hold credits on open lines
  $display("[%0d] hosts 0 and 1 hold back their NDR, DRS and BIREQ credits", cycle);
  qh_hold(0, 1'b1, 1'b1);
  qh_hold(1, 1'b1, 1'b1);
  for (int unsigned p = 0; p < ways; p++) begin
    int tag;
    host_read(0, sf_line(0, p, 4), META_NC, tag);
    host_write(1, sf_line(1, p, 5), random_line(), tag);
  end
  wait_cycles(200);
  stream_stop = 1'b0;
  fork
    qh_backlog(0);
    qh_backlog(1);
  join_none
  qh_wait_stuck(0, 1, 20000);

  // Host 3 on held lines
  for (int unsigned p = 0; p < ways; p++) begin
    if (FEATURE_SF && p % 2 == 0) begin
      shared_tags.push_back(qh_send_kept(sharer, OP_WR, META_NC, sf_line(sharer, p, 0)));
      shared_tags.push_back(qh_send_kept(sharer, OP_RD, META_E, sf_line(sharer, p, 2)));
    end else begin
      shared_tags.push_back(qh_send_kept(sharer, OP_RD, META_NC, sf_line(sharer, p, 4)));
      shared_tags.push_back(qh_send_kept(sharer, OP_WR, META_NC, sf_line(sharer, p, 5)));
    end
    shared_queued.push_back(cycle);
    shared_queued.push_back(cycle);
  end
  wait_cycles(200);

  // Hosts 2 and 3
  $display("[%0d] hosts 2 and 3 beside the held credits, host 3 with %0d shared requests sent",
           cycle, shared_tags.size());
  fork
    qh_flow(2, cycles, depth, limit, "beside the held credits", beside[2]);
    qh_flow(3, cycles, depth, limit, "beside the held credits", beside[3]);
  join
  qh_print_rate(2, cycles, alone[2], beside[2]);
  qh_print_rate(3, cycles, alone[3], beside[3]);
  foreach (shared_tags[i]) begin
    if (!hosts[sharer].done[shared_tags[i]]) waiting++;
  end
  $display("[%0d] host %0d: %0d of its %0d shared requests still wait", cycle, sharer, waiting,
           shared_tags.size());

  // Credits back, requests complete
  $display("[%0d] credits returned", cycle);
  stream_stop = 1'b1;
  qh_hold(0, 1'b0);
  qh_hold(1, 1'b0);
  wait fork;
  hosts_wait_idle(200000);
  foreach (shared_tags[i]) begin
    int waited = int'(hosts[sharer].rsp_cycle[shared_tags[i]] - shared_queued[i]);
    tb_check(hosts[sharer].done[shared_tags[i]],
             $sformatf("host %0d: shared request tag 0x%03x never completed", sharer,
                       shared_tags[i]));
    if (waited > longest) longest = waited;
  end
  $display("[%0d] host %0d: its shared requests waited up to %0d cycles", cycle, sharer, longest);
  qh_check_no_poison();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    tb_check(hosts[h].ndr_seen + hosts[h].drs_seen == hosts[h].issued,
             $sformatf("host %0d: %0d responses to %0d requests", h,
                       hosts[h].ndr_seen + hosts[h].drs_seen, hosts[h].issued));
  end
endtask
