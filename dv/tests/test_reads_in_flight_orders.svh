// Reads in flight, directed orders

  // Set the quotas and reserves of every host, lowering reserves before raising any so
  // that no write is cut by the clamp
  task automatic rif_set_shares(int unsigned quota[MaxHosts], int unsigned rbuf_quota[MaxHosts],
                                int unsigned reserve[MaxHosts],
                                int unsigned rbuf_reserve[MaxHosts]);
    for (int pass = 0; pass < 2; pass++) begin
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        automatic logic [31:0] value;
        cfg_read(RegTrackerReserve + 16'(4 * h), value);
        if ((pass == 0) == (reserve[h] < value)) begin
          cfg_write(RegTrackerReserve + 16'(4 * h), reserve[h]);
        end
        cfg_read(RegRbufReserve + 16'(4 * h), value);
        if ((pass == 0) == (rbuf_reserve[h] < value)) begin
          cfg_write(RegRbufReserve + 16'(4 * h), rbuf_reserve[h]);
        end
      end
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      cfg_write(RegTrackerQuota + 16'(4 * h), quota[h]);
      cfg_write(RegRbufQuota + 16'(4 * h), rbuf_quota[h]);
    end
  endtask

  // Send one case
  task automatic rif_send(int h, int unsigned reads, int unsigned writes, longint unsigned lines,
                          bit repeat_first);
    hpa_line_t base = hpa_line_t'(64'h4_0000_0000 >> LineOffsetW);
    int        order[$];
    for (int i = 0; i < int'(reads); i++) order.push_back(0);
    for (int i = 0; i < int'(writes); i++) order.push_back(1);
    order.shuffle();
    foreach (order[i]) begin
      hpa_line_t addr;
      int        tag;
      do addr = base + hpa_line_t'({$urandom, $urandom} % lines);
      while (hosts[h].line_out.exists(addr));
      if (order[i] == 0) host_read(h, addr, meta_e'($urandom_range(0, 2)), tag);
      else host_write(h, addr, random_line(), tag);
      if (repeat_first && order[i] == 0) begin
        host_read(h, addr, META_NC, tag);
        repeat_first = 1'b0;
      end
      wait_cycles($urandom_range(0, 3));
    end
  endtask

task automatic test_reads_in_flight_orders();
  int unsigned     target = (READ_BUF_SLOTS < HOME_ENTRIES) ? READ_BUF_SLOTS : HOME_ENTRIES;
  int unsigned     entries = HOME_ENTRIES;
  int unsigned     reset_quota[MaxHosts];
  int unsigned     reset_rbuf_quota[MaxHosts];
  int unsigned     reset_reserve[MaxHosts];
  int unsigned     reset_rbuf_reserve[MaxHosts];
  int unsigned     rbuf_reserve[MaxHosts];
  int unsigned     quota[MaxHosts];
  int unsigned     rbuf_quota[MaxHosts];
  int unsigned     reserve[MaxHosts];
  int unsigned     per_host = (target + target / 2 + NUM_HOSTS - 1) / NUM_HOSTS;
  longint unsigned lines = EXTENT_BYTES >> LineOffsetW;
  int              single = $urandom_range(0, NUM_HOSTS - 1);
  int              repeater = $urandom_range(0, NUM_HOSTS - 1);
  string           names[4] = '{"one host", "every host at the reset settings",
                                "every host with writes queued", "one line read twice"};

  // Reset shares of the model
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    reset_quota[h] = model.tracker_quota[h];
    reset_rbuf_quota[h] = model.rbuf_quota[h];
    reset_reserve[h] = model.tracker_reserve[h];
    reset_rbuf_reserve[h] = model.rbuf_reserve[h];
  end
  u_watchdog.set_limit(200000);
  media_all(40, 40, 0, 1'b1);
  bring_up();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    setup_region(h, 0, 64'h4_0000_0000, 1, 256, 0, longint'(h) << EXTENT_SHIFT, 1);
    hosts[h].max_in_flight = 256;
  end

  for (int kind = 0; kind < 4; kind++) begin
    int unsigned     expected = (kind == 3) ? target - 1 : target;
    longint          start;
    longint          quiet;
    longint unsigned ar_last;
    longint unsigned ar_start = medias[0].ar_count;
    int unsigned     sent_reads = 0;

    // Let one host alone hold the whole home with a random reserve that allows it, or
    // keep every host at its reset shares
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      quota[h] = reset_quota[h];
      rbuf_quota[h] = reset_rbuf_quota[h];
      reserve[h] = reset_reserve[h];
      rbuf_reserve[h] = reset_rbuf_reserve[h];
      if (kind == 0) begin
        int unsigned pick = $urandom_range(0, 2);
        int unsigned choices[3] = '{0, reset_reserve[h], entries};
        int unsigned rbuf_choices[3] = '{0, reset_rbuf_reserve[h], READ_BUF_SLOTS};
        reserve[h] = (h == single) ? choices[pick] : 0;
        rbuf_reserve[h] = (h == single) ? rbuf_choices[pick] : 0;
        if (h == single) begin
          quota[h] = entries;
          rbuf_quota[h] = READ_BUF_SLOTS;
        end
      end
    end
    rif_set_shares(quota, rbuf_quota, reserve, rbuf_reserve);
    $display("[%0d] %s: R held at port 0, host %0d reserve %0d", cycle, names[kind], single,
             reserve[single]);

    // Hold R and send reads
    medias[0].r_stall_pct = 100;
    fork
      begin
        for (int h = 0; h < int'(NUM_HOSTS); h++) begin
          if (kind == 0 && h != single) continue;
          fork
            automatic int hh = h;
            automatic int unsigned reads = (kind == 0) ? target + target / 4 : per_host;
            automatic int unsigned writes = (kind == 2) ? reads / 2 : 0;
            begin
              wait_cycles($urandom_range(0, 20));
              rif_send(hh, reads, writes, lines, kind == 3 && hh == repeater);
            end
          join_none
          sent_reads += (kind == 0) ? target + target / 4 : per_host;
        end
        wait fork;
      end
    join

    // Wait for the last AR
    start = cycle;
    quiet = 0;
    ar_last = medias[0].ar_count;
    while (quiet < 400 && cycle - start < 20000) begin
      @(posedge clk);
      quiet = (medias[0].ar_count == ar_last) ? quiet + 1 : 0;
      ar_last = medias[0].ar_count;
    end
    $display("[%0d] %s: %0d reads sent, %0d ARs, %0d outstanding at port 0", cycle, names[kind],
             sent_reads, medias[0].ar_count - ar_start, medias[0].reads_out);
    measure($sformatf("reads_in_flight_case%0d", kind),
            $sformatf("reads=%0d", medias[0].reads_out), $sformatf("=%0d", expected),
            medias[0].reads_out == expected);

    // Let the reads return
    medias[0].r_stall_pct = 0;
    hosts_wait_idle(50000);
  end

  // Restore the shares
  rif_set_shares(reset_quota, reset_rbuf_quota, reset_reserve, reset_rbuf_reserve);
endtask
