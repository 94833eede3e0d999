// Credit-hold test tasks

  // Requests kept in flight
  localparam int unsigned QhDepth = 8;

  // Media latency
  localparam int unsigned QhLatency = 40;

  // Wait limit of a request of a host whose credits flow, from the cycle it is queued at
  // the host to its response: the REQ to AR and R to DRS budgets, the media latency, four
  // cycles of late-counted use, and for each request of the host that can be ahead of it
  // one round of the home arbiter and of the dispatch arbiter over every host and one
  // cycle of each of the host's response and ingress channels
  function automatic int unsigned qh_limit(int unsigned depth);
    return 8 + 4 + QhLatency + 5 + depth * (2 * NUM_HOSTS + 2);
  endfunction

  // Count media reads
  function automatic void qh_watch_start();
    qh_reads = '{default: 0};
    qh_reads_max = '{default: 0};
    qh_ars = '{default: 0};
    qh_watch = 1'b1;
  endfunction

  // Largest count of a host's reads at any one media port since the last clear
  function automatic int unsigned qh_host_reads_max(int h);
    int unsigned high = 0;
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      if (qh_reads_max[h][m] > high) high = qh_reads_max[h][m];
    end
    return high;
  endfunction

  function automatic void qh_clear_max();
    qh_reads_max = '{default: 0};
  endfunction

  // Lines per media port
  function automatic longint unsigned qh_port_lines(int h);
    return (dec_info[h][0].size / dec_info[h][0].ways) >> LineOffsetW;
  endfunction

  // Keep host h's queue full
  task automatic qh_backlog(int h, int unsigned write_period = 3);
    lpc_host_state   st = hosts[h];
    int unsigned     epoch = st.epoch;
    int unsigned     ways = int'(dec_info[h][0].ways);
    longint unsigned lines = qh_port_lines(h);
    int unsigned     pos = 0;
    while (!stream_stop && st.epoch == epoch) begin
      hpa_line_t addr;
      int        tag;
      if (st.issue_q.size() >= 2 || st.in_flight >= st.max_in_flight || !rst_n_now) begin
        @(clk_tick);
        continue;
      end
      addr = line_at(h, 0, pos, {$urandom, $urandom} % lines);
      if (write_period != 0 && $urandom_range(1, write_period) == 1) begin
        host_write(h, addr, random_line(), tag);
      end
      else host_read(h, addr, META_NC, tag);
      pos = (pos + 1) % ways;
    end
  endtask

  // Wait for idle hosts
  task automatic qh_wait_stuck(int first, int last, longint limit);
    longint          start = cycle;
    longint          quiet = 0;
    longint unsigned sent = 0;
    forever begin
      longint unsigned now_sent = 0;
      for (int h = first; h <= last; h++) now_sent += hosts[h].sent;
      quiet = (now_sent == sent) ? quiet + 1 : 0;
      sent = now_sent;
      if (quiet >= 300) break;
      if (cycle - start > limit) begin
        tb_fail($sformatf("hosts %0d to %0d still sent requests after %0d cycles of backlog",
                          first, last, limit));
        break;
      end
      @(posedge clk);
    end
    for (int h = first; h <= last; h++) begin
      $display("[%0d] host %0d holds its credits with %0d requests outstanding, %0d answered",
               cycle, h, hosts[h].in_flight, hosts[h].ndr_seen + hosts[h].drs_seen);
    end
  endtask

  // Hold or return credits
  function automatic void qh_hold(int h, bit hold, bit bireq = 1'b0);
    hosts[h].hold_ndr = hold;
    hosts[h].hold_drs = hold;
    hosts[h].hold_bireq = hold && bireq;
  endfunction

  // Queue a request whose tag stays out of the pool after it completes, so that its
  // response can be read at the end of the test
  function automatic int qh_send_kept(int h, opcode_e op, meta_e meta, hpa_line_t addr);
    lpc_host_state st = hosts[h];
    host_req_t     req;
    int            tag = st.take_tag();
    req.opcode = op;
    req.meta = meta;
    req.addr = addr;
    req.tag = TagW'(tag);
    req.mask = '1;
    req.data = random_line();
    st.push(req, 1'b0, 1'b0);
    return tag;
  endfunction

  // Flowing host result
  typedef struct {
    longint unsigned answered;
    longint unsigned late;
    int              longest;
    longint unsigned ports_answered;
  } qh_flow_t;

  // Private traffic of host h
  task automatic qh_flow(input int h, input longint cycles, input int unsigned depth,
                         input int unsigned limit, input string phase, output qh_flow_t result,
                         input int skip = -1);
    lpc_host_state   st = hosts[h];
    int unsigned     ways = int'(dec_info[h][0].ways);
    longint unsigned lines = qh_port_lines(h);
    longint          stop = cycle + cycles;
    int              tags[$];
    longint          queued[$];
    bit              late[$];
    int              port_of[$];
    longint unsigned per_port[MaxMedia];
    int              tag;

    result = '{default: 0};
    per_port = '{default: 0};
    while (cycle < stop || tags.size() != 0) begin
      // Retire answered requests
      for (int i = tags.size() - 1; i >= 0; i--) begin
        if (st.done[tags[i]]) begin
          int waited = int'(st.rsp_cycle[tags[i]] - queued[i]);
          if (waited > result.longest) result.longest = waited;
          result.answered++;
          per_port[port_of[i]]++;
          tags.delete(i);
          queued.delete(i);
          late.delete(i);
          port_of.delete(i);
        end else if (!late[i] && cycle - queued[i] > longint'(limit)) begin
          late[i] = 1'b1;
          result.late++;
          tb_fail($sformatf("host %0d, %s: %s tag 0x%03x to HPA 0x%0x on media port %0d queued at cycle %0d, not answered within %0d cycles",
                            h, phase, st.tag_op[tags[i]].name(), tags[i],
                            longint'(st.tag_addr[tags[i]]) << LineOffsetW, port_of[i],
                            queued[i], limit));
        end
      end

      // Leave the rest open
      if (cycle >= stop + 8 * longint'(limit)) break;

      // Queue one more request
      if (cycle < stop && tags.size() < int'(depth) && st.issue_q.size() < 2 && rst_n_now) begin
        int unsigned pos;
        hpa_line_t   addr;
        do begin
          pos = $urandom_range(0, ways - 1);
          addr = line_at(h, 0, pos, {$urandom, $urandom} % lines);
        end while (st.line_out.exists(addr) || int'(dec_info[h][0].targets[pos]) == skip);
        case ($urandom_range(0, 5))
          0, 1: host_write(h, addr, random_line(), tag);
          2: host_write_partial(h, addr, random_line(), random_mask(), tag);
          default: host_read(h, addr, META_NC, tag);
        endcase
        tags.push_back(tag);
        queued.push_back(cycle);
        late.push_back(1'b0);
        port_of.push_back(int'(dec_info[h][0].targets[pos]));
      end
      @(posedge clk);
    end

    // Every home must have answered
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      if (per_port[m] != 0) result.ports_answered++;
    end
    tb_check(result.ports_answered == NUM_MEDIA - (skip >= 0),
             $sformatf("host %0d, %s: requests answered at %0d of the %0d media ports it used",
                       h, phase, result.ports_answered, NUM_MEDIA - (skip >= 0)));
    $display("[%0d] host %0d, %s: %0d requests answered in %0d cycles, longest wait %0d cycles (limit %0d), %0d late",
             cycle, h, phase, result.answered, cycles, result.longest, limit, result.late);
  endtask

  // Print the rate ratio
  function automatic void qh_print_rate(int h, longint cycles, qh_flow_t alone,
                                        qh_flow_t beside);
    real ratio = (alone.answered == 0) ? 0.0 : real'(beside.answered) / real'(alone.answered);
    $display("RATE host %0d: %0.3f requests per cycle alone, %0.3f beside the held credits, ratio %0.2f (%0d/%0d in %0d cycles)",
             h, real'(alone.answered) / real'(cycles), real'(beside.answered) / real'(cycles),
             ratio, beside.answered, alone.answered, cycles);
  endfunction

  // Check that no host got a poisoned response, since every access was allowed
  function automatic void qh_check_no_poison();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      tb_check(hosts[h].poison_seen == 0,
               $sformatf("host %0d: %0d poisoned responses to allowed requests", h,
                         hosts[h].poison_seen));
    end
  endfunction
