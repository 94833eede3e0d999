// Scrub beside full read buffers

  // Port-local lines kept out of the host reads, so that no scrub read of the test waits
  // behind a host request on its line
  localparam longint RbufFullScrubLines = 64;

  // Poisoned scrub lines
  localparam longint RbufFullPoisonLine = 16;

  // Reads of the fill that have not reached AR, keyed by port and port-local line, their
  // count per host and port, and the ARs of other reads per port
  bit              rbuf_full_watch;
  int              rbuf_full_open_host[longint];
  int              rbuf_full_open_tag[longint];
  int unsigned     rbuf_full_short[MaxHosts][MaxMedia];
  longint unsigned rbuf_full_other_ars[MaxMedia];

  function automatic longint rbuf_full_key(int port, longint line);
    return (longint'(port) << 40) | line;
  endfunction

  // Count ARs of the fill
  task automatic rbuf_full_monitor();
    while (rbuf_full_watch) begin
      @(posedge clk);
      for (int m = 0; m < int'(NUM_MEDIA) && rst_n; m++) begin
        if (media_arvalid[m] && media_arready[m] === 1'b1) begin
          longint key = rbuf_full_key(m, longint'(media_araddr[m]) >> LineOffsetW);
          if (rbuf_full_open_host.exists(key)) begin
            rbuf_full_short[rbuf_full_open_host[key]][m]--;
            rbuf_full_open_host.delete(key);
            rbuf_full_open_tag.delete(key);
          end else begin
            rbuf_full_other_ars[m]++;
          end
        end
      end
    end
  endtask

  // Keep one read of host h short of AR at every home
  // A new read goes to a port only once the previous one there has reached AR, so
  // a read short of AR waits at the head of its request FIFO.
  task automatic rbuf_full_reads(int h);
    lpc_host_state   st = hosts[h];
    int unsigned     epoch = st.epoch;
    int unsigned     ways = int'(dec_info[h][0].ways);
    longint unsigned lines = qh_port_lines(h);
    int unsigned     pos = 0;
    while (!stream_stop && st.epoch == epoch) begin
      int              port = -1;
      longint unsigned local_addr;
      hpa_line_t       addr;
      longint          key;
      int              tag;

      // Next port short of AR
      if (st.issue_q.size() < 2 && st.in_flight < st.max_in_flight && rst_n_now) begin
        for (int i = 0; i < int'(ways) && port < 0; i++) begin
          int unsigned next = (pos + i) % ways;
          if (rbuf_full_short[h][dec_info[h][0].targets[next]] == 0) begin
            pos = next;
            port = int'(dec_info[h][0].targets[next]);
          end
        end
      end
      if (port < 0) begin
        @(clk_tick);
        continue;
      end

      // Pick an idle line
      forever begin
        int decoded_port;
        addr = line_at(h, 0, pos, {$urandom, $urandom} % lines);
        void'(decode_hpa(h, longint'(addr) << LineOffsetW, decoded_port, local_addr));
        key = rbuf_full_key(port, longint'(local_addr >> LineOffsetW));
        if (decoded_port == port && !st.line_out.exists(addr) &&
            !rbuf_full_open_host.exists(key) &&
            longint'(local_addr >> LineOffsetW) >= RbufFullScrubLines) begin
          break;
        end
      end

      // Queue and count it
      host_read(h, addr, META_NC, tag);
      if (tag < 0) break;
      rbuf_full_open_host[key] = h;
      rbuf_full_open_tag[key] = tag;
      rbuf_full_short[h][port]++;
      pos = (pos + 1) % ways;
    end
  endtask

  // Check that every home holds a full read buffer
  // With every RBUF_RESERVE at 0 and no background op, a read below its quota at the
  // head of its FIFO is refused at an idle tracker only when the hosts hold every
  // slot, and each held slot is an unanswered read past AR.
  function automatic bit rbuf_full_check(string phase);
    bit full = 1'b1;
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      longint past_ar = 0;
      int     waiting = 0;
      longint shortest = -1;

      // Count waiting reads
      foreach (rbuf_full_open_host[key]) begin
        if (int'(key >> 40) == m) begin
          automatic int     h = rbuf_full_open_host[key];
          automatic longint waited = cycle - hosts[h].sent_cycle[rbuf_full_open_tag[key]];
          waiting++;
          if (shortest < 0 || waited < shortest) shortest = waited;
        end
      end

      // Count reads past AR
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        for (int tag = 0; tag < NumTags; tag++) begin
          int              port;
          longint unsigned local_addr;
          if (hosts[h].expect_count[tag] <= 0 || hosts[h].tag_op[tag] != OP_RD) continue;
          if (decode_hpa(h, longint'(hosts[h].tag_addr[tag]) << LineOffsetW, port,
                         local_addr) && port == m &&
              !rbuf_full_open_host.exists(rbuf_full_key(m, longint'(local_addr >> LineOffsetW)))) begin
            past_ar++;
          end
        end
      end
      $display("[%0d] %s, home %0d: %0d unanswered reads past AR, %0d reads of %0d hosts refused at their request FIFO heads, the shortest for %0d cycles",
               cycle, phase, m, past_ar, waiting, NUM_HOSTS, shortest);
      if (waiting == 0 || past_ar < longint'(READ_BUF_SLOTS)) full = 1'b0;
      tb_check(waiting == int'(NUM_HOSTS),
               $sformatf("%s, home %0d: reads of %0d hosts wait at their request FIFO heads, not %0d, so its read-buffer pool may not be closed",
                         phase, m, waiting, NUM_HOSTS));
      tb_check(past_ar >= longint'(READ_BUF_SLOTS),
               $sformatf("%s, home %0d: %0d unanswered reads past AR, fewer than the %0d read-buffer slots",
                         phase, m, past_ar, READ_BUF_SLOTS));
    end
    return full;
  endfunction

task automatic test_qos_scrub_rbuf_full();
  int unsigned     interval = 2;
  longint          scrub_lines = 32;
  longint          scrub_limit;
  longint          start;
  longint unsigned held_sent = 0;
  longint unsigned sent_after = 0;
  logic [31:0]     progress = '0;
  logic [31:0]     last;
  logic [31:0]     status;
  bit              full;

  u_watchdog.set_limit(400000);
  media_all(QhLatency, QhLatency, 0, 1'b1);
  setup_default();
  for (int h = 0; h < int'(NUM_HOSTS); h++) hosts[h].max_in_flight = 1024;

  // Take every read-buffer slot
  $display("[%0d] every RBUF_RESERVE to 0 and every RBUF_QUOTA to %0d", cycle, READ_BUF_SLOTS);
  for (int h = 0; h < int'(NUM_HOSTS); h++) cfg_write(RegRbufReserve + 16'(4 * h), 32'd0);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    cfg_write(RegRbufQuota + 16'(4 * h), 32'(READ_BUF_SLOTS));
  end

  // Read them back, because the check of the full read buffers rests on these values
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    qr_expect_reg(RegRbufReserve + 16'(4 * h), 32'd0, '1, $sformatf("RBUF_RESERVE[%0d]", h));
    qr_expect_reg(RegRbufQuota + 16'(4 * h), 32'(READ_BUF_SLOTS), '1,
                  $sformatf("RBUF_QUOTA[%0d]", h));
  end
  wait_cycles(8);

  // Fill the read buffers
  $display("[%0d] hosts 0 to %0d hold back their NDR and DRS credits behind reads over every home",
           cycle, NUM_HOSTS - 1);
  rbuf_full_open_host.delete();
  rbuf_full_open_tag.delete();
  rbuf_full_short = '{default: 0};
  rbuf_full_watch = 1'b1;
  fork
    rbuf_full_monitor();
  join_none
  stream_stop = 1'b0;
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    qh_hold(h, 1'b1);
    fork
      automatic int hh = h;
      rbuf_full_reads(hh);
    join_none
  end
  qh_wait_stuck(0, int'(NUM_HOSTS) - 1, 20000);
  for (int h = 0; h < int'(NUM_HOSTS); h++) held_sent += hosts[h].sent;
  full = rbuf_full_check("credits held");

  // Scrub with credits held
  if (FEATURE_SCRUB) begin
    scrub_limit = scrub_lines * (longint'(interval) + 2 * bg_op_limit());
    for (int m = 0; m < int'(NUM_MEDIA); m++) media_poison(m, RbufFullPoisonLine, MEDIA_POISON);
    rbuf_full_other_ars = '{default: 0};
    if (!full) $display("[%0d] the scrub starts without every read buffer shown full", cycle);
    $display("[%0d] scrub at interval %0d, %0d lines within %0d cycles", cycle, interval,
             scrub_lines, scrub_limit);
    start = cycle;
    qr_scrub_start(interval);
    forever begin
      last = progress;
      cfg_read(RegScrubProgress, progress);
      if (progress != last) $display("[%0d] SCRUB_PROGRESS %0d", cycle, progress);
      if (longint'(progress) >= scrub_lines) break;
      if (cycle - start > scrub_limit) begin
        cfg_read(RegScrubStatus, status);
        tb_fail($sformatf("SCRUB_PROGRESS reads %0d %0d cycles after the start, short of %0d lines within %0d cycles, with the credits held (SCRUB_STATUS.BUSY %0d)",
                          progress, cycle - start, scrub_lines, scrub_limit, status[0]));
        break;
      end
    end
    $display("[%0d] SCRUB_PROGRESS %0d after %0d cycles", cycle, progress, cycle - start);
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      $display("[%0d] media %0d: %0d scrub reads reached AR", cycle, m, rbuf_full_other_ars[m]);
    end

    // Stop the scrub before the credits return, so that it reads each line once
    cfg_write(RegScrubControl, 32'h0);
    void'(rbuf_full_check("after the scrub"));
  end else begin
    logic [31:0] value;
    bit          slverr;
    cfg_read_status(RegScrubControl, value, slverr);
    tb_check(slverr, "SCRUB_CONTROL answered without PSLVERR in a build without the scrub");
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) sent_after += hosts[h].sent;
  tb_check(sent_after == held_sent,
           $sformatf("hosts sent %0d requests while they held their credits and the homes refused them",
                     sent_after - held_sent));

  // Credits back, tags complete
  $display("[%0d] credits returned", cycle);
  stream_stop = 1'b1;
  rbuf_full_watch = 1'b0;
  for (int h = 0; h < int'(NUM_HOSTS); h++) qh_hold(h, 1'b0);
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

  // One scrub record per port
  if (FEATURE_SCRUB) begin
    err_rec_t recs[$];
    int       others;
    bit       seen[MaxMedia];
    qr_scrub_stop();
    wait_cycles(20);
    if (longint'(progress) <= RbufFullPoisonLine) begin
      $display("[%0d] no scrub poison record expected, the scrub stopped before line %0d",
               cycle, RbufFullPoisonLine);
      return;
    end
    qr_take_records(SRC_SCRUB, ERR_SCRUB_POISON, recs, others);
    $display("[%0d] %0d scrub poison records and %0d others", cycle, recs.size(), others);
    tb_check(recs.size() == int'(NUM_MEDIA) && others == 0,
             $sformatf("%0d scrub poison records and %0d others, expected %0d and 0",
                       recs.size(), others, NUM_MEDIA));
    seen = '{default: 1'b0};
    foreach (recs[i]) begin
      int port = int'(recs[i].port);
      ras_expect_record(recs[i], SRC_SCRUB, ERR_SCRUB_POISON, 0, 0, port,
                        RbufFullPoisonLine << LineOffsetW, "scrub read of the poisoned line");
      if (port < int'(NUM_MEDIA)) begin
        tb_check(!seen[port], $sformatf("second scrub poison record for media port %0d", port));
        seen[port] = 1'b1;
      end
    end
  end
endtask
