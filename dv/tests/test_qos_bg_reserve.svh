// Background ops beside full pools

  // Wait limit of one background op at a home whose hosts are all held, from the cycle
  // it can be taken to the cycle its unit is back: 33 picks under the background rule
  // at the home and 33 more at the media channel, the REQ to AR budget (8), the media
  // latency, the R to DRS budget (5) for the media response to free the entry, and 8
  // cycles for a freed unit to return to the pool. Ops are counted one at a time, as a
  // reserve of one unit allows.
  function automatic longint bg_op_limit();
    return 33 + 33 + 8 + longint'(QhLatency) + 5 + 8;
  endfunction

  // Read-buffer slots held
  function automatic longint bg_rbuf_held(int m, int last);
    longint reserve = longint'(READ_BUF_SLOTS) / (2 * longint'(NUM_HOSTS));
    longint held = 0;
    if (reserve < 1) reserve = 1;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      longint reads = 0;
      for (int tag = 0; h < last && tag < NumTags; tag++) begin
        int              port;
        longint unsigned local_addr;
        if (hosts[h].expect_count[tag] <= 0 || hosts[h].tag_op[tag] != OP_RD) continue;
        if (decode_hpa(h, longint'(hosts[h].tag_addr[tag]) << LineOffsetW, port, local_addr) &&
            port == m) begin
          reads++;
        end
      end
      held += (reads > reserve) ? reads : reserve;
    end
    return held;
  endfunction

  // Keep host h's queue full, two writes in three
  // The focus home fills first, so each host stops on a full pool there.
  task automatic bg_backlog(int h, int focus);
    lpc_host_state   st = hosts[h];
    int unsigned     epoch = st.epoch;
    int unsigned     ways = int'(dec_info[h][0].ways);
    longint unsigned lines = qh_port_lines(h);
    int unsigned     focus_pos = 0;
    int unsigned     pos = 0;
    bit              at_focus = 1'b1;
    for (int i = 0; i < int'(ways); i++) begin
      if (int'(dec_info[h][0].targets[i]) == focus) focus_pos = i;
    end
    while (!stream_stop && st.epoch == epoch) begin
      hpa_line_t addr;
      int        tag;
      if (st.issue_q.size() >= 2 || st.in_flight >= st.max_in_flight || !rst_n_now) begin
        @(clk_tick);
        continue;
      end
      addr = line_at(h, 0, at_focus ? focus_pos : pos, {$urandom, $urandom} % lines);
      case ($urandom_range(0, 2))
        0: host_write(h, addr, random_line(), tag);
        1: host_write_partial(h, addr, random_line(), random_mask(), tag);
        default: host_read(h, addr, META_NC, tag);
      endcase
      if (!at_focus) pos = (pos + 1) % ways;
      at_focus = !at_focus;
    end
  endtask

task automatic test_qos_bg_reserve();
  int              flow = int'(NUM_HOSTS) - 1;
  int              port = (NUM_MEDIA > 1) ? 1 : 0;
  longint          lines = longint'(EXTENT_BYTES >> LineOffsetW);
  int unsigned     interval = 2;
  longint          scrub_lines = 32;
  longint          zero_limit;
  longint          scrub_limit;
  int unsigned     extent;
  longint unsigned held_sent = 0;
  longint unsigned sent_after = 0;
  longint          start;
  mb_rc_e          rc;

  if (NUM_HOSTS < 2) begin
    tb_fail("the background reserve test needs at least two hosts");
    return;
  end
  u_watchdog.set_limit(400000);
  media_all(QhLatency, QhLatency, 0, 1'b1);
  setup_default();
  for (int h = 0; h < flow; h++) hosts[h].max_in_flight = 1024;

  // Zeroing takes one op per line, plus 1,000 cycles for the mailbox commands and polls.
  // A scrub line takes the interval and, with zero writes still queued, a zero write and
  // a scrub read in turn.
  zero_limit = lines * bg_op_limit() + 1000;
  scrub_limit = scrub_lines * (longint'(interval) + 2 * bg_op_limit());

  // Fill the pools
  $display("[%0d] hosts 0 to %0d hold back their NDR and DRS credits, backlog mostly on media port %0d",
           cycle, flow - 1, port);
  stream_stop = 1'b0;
  for (int h = 0; h < flow; h++) begin
    qh_hold(h, 1'b1);
    fork
      automatic int hh = h;
      bg_backlog(hh, port);
    join_none
  end
  qh_wait_stuck(0, flow - 1, 20000);
  for (int h = 0; h < flow; h++) held_sent += hosts[h].sent;

  // Release to FREE
  if (FEATURE_DC) begin
    extent_state_e       state;
    logic [MaxHosts-1:0] mask;
    bit                  shared;
    extent = port * MEDIA_EXTENTS + int'(dec_info[flow][0].dpa_base >> EXTENT_SHIFT);
    $display("[%0d] host %0d releases extent %0d on media port %0d, %0d lines, limit %0d cycles",
             cycle, flow, extent, port, lines, zero_limit);
    start = cycle;
    cfg_release_extent(extent, 1, rc);
    tb_check(rc == MB_RC_OK, $sformatf("RELEASE_EXTENT %0d returned %s", extent, rc.name()));
    forever begin
      cfg_get_extent(extent, state, mask, shared, rc);
      if (rc == MB_RC_OK && state == EXT_FREE) break;
      if (rc != MB_RC_OK || cycle - start > zero_limit) begin
        tb_fail($sformatf("extent %0d is %s (rc %s) %0d cycles after its release, limit %0d, with the credits held",
                          extent, state.name(), rc.name(), cycle - start, zero_limit));
        break;
      end
      wait_cycles(64);
    end
    $display("[%0d] extent %0d %s after %0d cycles", cycle, extent, state.name(), cycle - start);
  end else begin
    cfg_release_extent(0, 1, rc);
    tb_check(rc == MB_RC_UNSUPPORTED,
             $sformatf("RELEASE_EXTENT without extents returned %s", rc.name()));
  end

  // Scrub with room
  if (FEATURE_SCRUB) begin
    logic [31:0] progress;
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      longint held = bg_rbuf_held(m, flow);
      $display("[%0d] home %0d: the hosts hold at most %0d of %0d read-buffer slots", cycle, m,
               held, READ_BUF_SLOTS);
      tb_check(held < longint'(READ_BUF_SLOTS),
               $sformatf("home %0d: the backlog may hold all %0d read-buffer slots, which stops scrub reads, so the scrub check does not apply",
                         m, READ_BUF_SLOTS));
    end
    $display("[%0d] scrub at interval %0d, %0d lines within %0d cycles", cycle, interval,
             scrub_lines, scrub_limit);
    start = cycle;
    qr_scrub_start(interval);
    forever begin
      cfg_read(RegScrubProgress, progress);
      if (longint'(progress) >= scrub_lines) break;
      if (cycle - start > scrub_limit) begin
        tb_fail($sformatf("SCRUB_PROGRESS reads %0d %0d cycles after the start, short of %0d lines within %0d cycles, with the credits held",
                          progress, cycle - start, scrub_lines, scrub_limit));
        break;
      end
    end
    $display("[%0d] SCRUB_PROGRESS %0d after %0d cycles", cycle, progress, cycle - start);
  end else begin
    logic [31:0] value;
    bit          slverr;
    cfg_read_status(RegScrubControl, value, slverr);
    tb_check(slverr, "SCRUB_CONTROL answered without PSLVERR in a build without the scrub");
  end
  for (int h = 0; h < flow; h++) sent_after += hosts[h].sent;
  $display("[%0d] hosts 0 to %0d sent %0d requests while the background ops ran", cycle, flow - 1,
           sent_after - held_sent);

  // Credits back, tags complete
  $display("[%0d] credits returned", cycle);
  stream_stop = 1'b1;
  for (int h = 0; h < flow; h++) qh_hold(h, 1'b0);
  wait fork;
  if (FEATURE_SCRUB) qr_scrub_stop();
  hosts_wait_idle(200000);
  if (FEATURE_DC) cfg_wait_extent_free(extent);
  qh_check_no_poison();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    $display("[%0d] host %0d: %0d requests issued, %0d NDR and %0d DRS", cycle, h,
             hosts[h].issued, hosts[h].ndr_seen, hosts[h].drs_seen);
    tb_check(hosts[h].ndr_seen + hosts[h].drs_seen == hosts[h].issued,
             $sformatf("host %0d: %0d responses to %0d requests", h,
                       hosts[h].ndr_seen + hosts[h].drs_seen, hosts[h].issued));
  end
endtask
