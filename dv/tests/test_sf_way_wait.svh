// Snoop-filter way wait

  localparam int unsigned SwwIds = 1 << MEDIA_ID_WIDTH;

  typedef struct {
    int        host;
    hpa_line_t addr;
    longint    bireq_at;
    longint    birsp_at;
  } sww_answer_t;

  // BI answers and media latency
  int          sww_port = -1;
  longint      sww_bireq_at[MaxHosts][256];
  hpa_line_t   sww_bireq_addr[MaxHosts][256];
  bit          sww_bireq_open[MaxHosts][256];
  sww_answer_t sww_answers[$];
  longint      sww_ar_at[SwwIds][$];
  longint      sww_wr_at[SwwIds][$];
  longint      sww_aw_at[$];
  int          sww_aw_id[$];
  longint      sww_w_at[$];
  longint      sww_done_at[$];
  longint      sww_latency[$];
  longint      sww_aw_first;
  longint      sww_w_first;

  always @(posedge clk) begin
    if (sww_port >= 0 && rst_n) begin
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        if (host_bireq_valid[h]) begin
          sww_bireq_at[h][host_bireq[h].id] = cycle;
          sww_bireq_addr[h][host_bireq[h].id] = host_bireq[h].addr;
          sww_bireq_open[h][host_bireq[h].id] = 1'b1;
        end
        if (host_birsp_valid[h] && sww_bireq_open[h][host_birsp[h].id]) begin
          sww_answer_t answer;
          answer.host = h;
          answer.addr = sww_bireq_addr[h][host_birsp[h].id];
          answer.bireq_at = sww_bireq_at[h][host_birsp[h].id];
          answer.birsp_at = cycle;
          sww_answers.push_back(answer);
          sww_bireq_open[h][host_birsp[h].id] = 1'b0;
        end
      end

      // Media access times
      if (media_arvalid[sww_port] && media_arready[sww_port]) begin
        sww_ar_at[media_arid[sww_port]].push_back(cycle);
      end
      if (media_rvalid[sww_port] && media_rready[sww_port] &&
          sww_ar_at[media_rid[sww_port]].size() != 0) begin
        sww_done_at.push_back(cycle);
        sww_latency.push_back(cycle - sww_ar_at[media_rid[sww_port]].pop_front());
      end
      if (media_awvalid[sww_port] && media_awready[sww_port]) begin
        sww_aw_at.push_back(cycle);
        sww_aw_id.push_back(int'(media_awid[sww_port]));
      end
      if (media_wvalid[sww_port] && media_wready[sww_port]) sww_w_at.push_back(cycle);
      while (sww_aw_at.size() != 0 && sww_w_at.size() != 0) begin
        sww_aw_first = sww_aw_at.pop_front();
        sww_w_first = sww_w_at.pop_front();
        sww_wr_at[sww_aw_id.pop_front()].push_back((sww_aw_first > sww_w_first) ? sww_aw_first :
                                                   sww_w_first);
      end
      if (media_bvalid[sww_port] && media_bready[sww_port] &&
          sww_wr_at[media_bid[sww_port]].size() != 0) begin
        sww_done_at.push_back(cycle);
        sww_latency.push_back(cycle - sww_wr_at[media_bid[sww_port]].pop_front());
      end
    end
  end

  // Longest delay and latency
  function automatic void sww_terms(longint from, longint to, output longint d,
                                    output longint l);
    d = 0;
    l = 0;
    foreach (sww_answers[i]) begin
      if (sww_answers[i].birsp_at >= from && sww_answers[i].birsp_at <= to &&
          sww_answers[i].birsp_at - sww_answers[i].bireq_at > d) begin
        d = sww_answers[i].birsp_at - sww_answers[i].bireq_at;
      end
    end
    foreach (sww_done_at[i]) begin
      if (sww_done_at[i] >= from && sww_done_at[i] <= to && sww_latency[i] > l) begin
        l = sww_latency[i];
      end
    end
  endfunction

  // BIREQ answered before a cycle
  function automatic bit sww_answered(int h, hpa_line_t addr, longint cutoff);
    foreach (sww_answers[i]) begin
      if (sww_answers[i].host == h && sww_answers[i].addr == addr &&
          sww_answers[i].birsp_at < cutoff) return 1'b1;
    end
    return 1'b0;
  endfunction

task automatic test_sf_way_wait();
  int unsigned delays[4] = '{60, 150, 300, 150};
  int unsigned aheads[4] = '{0, 0, 0, 5};
  int          holder = 0;
  int          asker = 1;
  int          reader = 2;

  if (!FEATURE_SF || NUM_HOSTS < 3) begin
    tb_fail("sf_way_wait needs the snoop filter and three hosts");
    return;
  end
  media_all(40, 40, 0, 1'b1);
  sf_evict_setup();
  sww_port = sf_port(0);

  foreach (delays[round]) begin
    int unsigned      set;
    int unsigned      delay;
    bit               earlier;
    bit               pending;
    int               tags[SfWays];
    int               ahead_tags[$];
    int               ahead_hosts[$];
    int               tag;
    longint unsigned  bireqs;
    longint           req_at;
    longint           drs_at;
    longint           wait_cycles_seen;
    longint           d;
    longint           l;
    longint           bound;
    int unsigned      p;
    int unsigned      q;
    int unsigned      a;
    int unsigned      b;
    int unsigned      e;
    logic [DataW-1:0] data;
    bit               poison;

    set = round;
    delay = delays[round];

    // Holder takes every way
    for (int k = 0; k < int'(SfWays); k++) begin
      if (k % 2 == 0) sf_make_modified(holder, sf_set_hpa(holder, k, set), random_line());
      else sf_fill(holder, sf_set_hpa(holder, k, set), 1'b1);
    end

    // RD E with delayed answers
    hosts[holder].bi_delay_min = delay;
    hosts[holder].bi_delay_max = delay;
    bireqs = sf_bireqs(holder);
    for (int k = 0; k < int'(SfWays); k++) host_read(asker, sf_set_hpa(asker, k, set), META_E, tags[k]);
    for (int waited = 0; sf_bireqs(holder) < bireqs + 8; waited++) begin
      if (waited > 2000) begin
        tb_fail($sformatf("round %0d: host %0d saw %0d BIREQs, not 8", round, holder,
                          sf_bireqs(holder) - bireqs));
        return;
      end
      @(posedge clk);
    end
    $display("[%0d] round %0d: %0d BIREQs to host %0d, each answered after %0d cycles", cycle,
             round, sf_bireqs(holder) - bireqs, holder, delay);

    // Other new lines first
    ahead_tags.delete();
    ahead_hosts.delete();
    for (int n = 0; n < int'(aheads[round]); n++) begin
      ahead_hosts.push_back(3 + n % (NUM_HOSTS - 3));
      host_read(ahead_hosts[n], sf_set_hpa(ahead_hosts[n], SfWays + n, set), META_S, tag);
      ahead_tags.push_back(tag);
    end
    if (aheads[round] != 0) wait_cycles(4);

    // RD S to the full set
    host_read(reader, sf_set_hpa(reader, SfWays + aheads[round], set), META_S, tag);
    sf_wait(reader, tag, data, poison, "read of a new line in a full set");
    req_at = hosts[reader].sent_cycle[tag];
    drs_at = hosts[reader].rsp_cycle[tag];
    wait_cycles_seen = drs_at - req_at;

    // Count the bound terms
    p = 0;
    q = 0;
    a = 1;
    e = 0;
    for (int k = 0; k < int'(SfWays); k++) begin
      earlier = hosts[asker].sent_cycle[tags[k]] < req_at;
      pending = !hosts[asker].done[tags[k]] || hosts[asker].rsp_cycle[tags[k]] > req_at;
      if (earlier && !sww_answered(holder, sf_set_hpa(holder, k, set), req_at)) p++;
      if (earlier && pending) begin
        q = 1;
        if (1 + ((k % 2 == 0) ? 2 : 1) > int'(a)) a = 1 + ((k % 2 == 0) ? 2 : 1);
      end
    end
    foreach (ahead_tags[n]) begin
      earlier = hosts[ahead_hosts[n]].sent_cycle[ahead_tags[n]] < req_at;
      pending = !hosts[ahead_hosts[n]].done[ahead_tags[n]] ||
                hosts[ahead_hosts[n]].rsp_cycle[ahead_tags[n]] > req_at;
      if (earlier && pending) begin
        p++;
        e++;
        q = 1;
      end
    end
    b = (p == 0) ? 1 : q * ((p - 1) / 8 + 1) + 1;
    sww_terms(req_at, drs_at, d, l);
    bound = 32 + 2 * p + (e / 4 + 1) * (b * (d + 32) + a * (l + 12));
    $display("[%0d] round %0d: p %0d q %0d a %0d b %0d e %0d D %0d L %0d", cycle, round, p, q, a,
             b, e, d, l);
    measure($sformatf("sf_way_wait_d%0d_e%0d", delay, e), $sformatf("cycles=%0d", wait_cycles_seen),
            $sformatf("<=%0d", bound), wait_cycles_seen <= bound);
    for (int k = 0; k < int'(SfWays); k++) sf_wait(asker, tags[k], data, poison, "exclusive read");
    foreach (ahead_tags[n]) sf_wait(ahead_hosts[n], ahead_tags[n], data, poison, "earlier read");
    hosts_wait_idle();
    hosts[holder].bi_delay_min = 0;
    hosts[holder].bi_delay_max = 8;
  end
  sww_port = -1;
endtask
