// Random shared traffic

  // Single writer check
  function automatic void sf_check_single_writer(int unsigned pos[$], longint unsigned idx[$]);
    foreach (pos[i]) begin
      int owners = 0;
      int readers = 0;
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        hpa_line_t addr = sf_line(h, pos[i], idx[i]);
        if (!hosts[h].line_state.exists(addr)) continue;
        if (hosts[h].line_state[addr] inside {LINE_E, LINE_M}) owners++;
        else readers++;
      end
      if (owners > 1 || (owners == 1 && readers != 0)) begin
        tb_fail($sformatf("line %0d at position %0d: %0d hosts with write permission, %0d readers",
                          idx[i], pos[i], owners, readers));
      end
    end
  endfunction

task automatic test_sf_random();
  int unsigned     ops = 700;
  int unsigned     ways = (default_ways() > 4) ? 4 : default_ways();
  int unsigned     per_port = 6;
  longint unsigned sets;
  longint unsigned stride = 1;
  int unsigned     extents = 1;
  int unsigned     pos[$];
  longint unsigned idx[$];
  void'($value$plusargs("OPS=%d", ops));

  // Random credits and delays
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    host_credits(h, $urandom_range(2, 64), $urandom_range(2, 64), $urandom_range(1, 8));
    hosts[h].withhold_pct = $urandom_range(0, 20);
    hosts[h].stall_pct = $urandom_range(0, 10);
    hosts[h].bi_delay_min = $urandom_range(0, 4);
    hosts[h].bi_delay_max = hosts[h].bi_delay_min + $urandom_range(0, 40);
    hosts[h].max_in_flight = $urandom_range(4, 32);
    $display("host %0d: NDR %0d DRS %0d BIREQ %0d credits, %0d%% withheld, answers after %0d to %0d cycles",
             h, hosts[h].ndr_credits, hosts[h].drs_credits, hosts[h].bireq_credits,
             hosts[h].withhold_pct, hosts[h].bi_delay_min, hosts[h].bi_delay_max);
  end
  reset_dut();
  for (int m = 0; m < int'(NUM_MEDIA); m++) begin
    int unsigned lat = $urandom_range(1, 40);
    media_latency(m, lat, lat + $urandom_range(0, 60));
    media_stall(m, $urandom_range(0, 20), $urandom_range(0, 20), $urandom_range(0, 20),
                $urandom_range(0, 20), $urandom_range(0, 20));
    medias[m].reorder = 1'b1;
  end

  // Lines of one snoop-filter set per port when the build's sets allow it, so
  // evictions are frequent, else a few neighbouring lines
  sets = env.sf_sets(SF_ENTRIES);
  if (sets * 24 * 64 <= longint'(MEDIA_EXTENTS / 2) * EXTENT_BYTES) begin
    stride = sets;
    per_port = 20;
    extents = int'((sets * 24 * 64 + EXTENT_BYTES - 1) / EXTENT_BYTES);
  end
  sf_setup(ways, extents);
  for (int unsigned p = 0; p < ways; p++) begin
    for (int unsigned k = 0; k < per_port; k++) begin
      pos.push_back(p);
      idx.push_back((stride == 1) ? longint'(k) : sf_set_line(p % 2, k));
    end
  end
  $display("[%0d] %0d hosts share %0d lines on %0d ports, %0d per set of %0d, %0d ops each",
           cycle, NUM_HOSTS, pos.size(), ways, stride == 1 ? 0 : per_port, sets, ops);

  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      env.shared_stream(hh, ops, pos, idx);
    join_none
  end
  wait fork;
  hosts_wait_idle();
  sf_check_single_writer(pos, idx);
  $display("[%0d] streams done, %0d BIREQs, %0d dirty answers", cycle,
           hosts[0].bireq_seen + hosts[1].bireq_seen, hosts[0].birsp_dirty_count);

  // Read every line back
  foreach (pos[i]) begin
    logic [DataW-1:0] data;
    bit               poison;
    int               h = i % NUM_HOSTS;
    hpa_line_t        addr = sf_line(h, pos[i], idx[i]);
    if (hosts[h].line_state.exists(addr) && hosts[h].line_state[addr] == LINE_M) begin
      h = (h + 1) % NUM_HOSTS;
      addr = sf_line(h, pos[i], idx[i]);
    end
    host_read_wait(h, addr, META_NC, data, poison);
    tb_check(!poison, $sformatf("read back of line %0d poisoned", i));
  end
  $display("[%0d] %0d lines read back", cycle, pos.size());
endtask
