// Snoop-filter test tasks

  // Watched line transfers
  int     sf_watch_port = -1;
  longint sf_watch_line = -1;
  longint sf_ar_cycles[$];
  longint sf_w_cycles[$];
  longint sf_b_cycles[$];

  always @(posedge clk) begin
    if (sf_watch_port >= 0 && rst_n) begin
      if (media_arvalid[sf_watch_port] && media_arready[sf_watch_port] &&
          longint'(media_araddr[sf_watch_port] >> LineOffsetW) == sf_watch_line) begin
        sf_ar_cycles.push_back(cycle);
      end
      if (media_awvalid[sf_watch_port] && media_awready[sf_watch_port] &&
          longint'(media_awaddr[sf_watch_port] >> LineOffsetW) == sf_watch_line) begin
        sf_w_cycles.push_back(cycle);
      end
      if (media_bvalid[sf_watch_port] && media_bready[sf_watch_port]) sf_b_cycles.push_back(cycle);
    end
  end

  // Watch one shared line
  function automatic void sf_watch(int unsigned pos, longint unsigned line);
    sf_watch_port = int'(env.shared_targets[pos]);
    sf_watch_line = env.shared_media_line(line);
    sf_ar_cycles.delete();
    sf_w_cycles.delete();
    sf_b_cycles.delete();
  endfunction

  function automatic hpa_line_t sf_line(int h, int unsigned pos, longint unsigned line);
    return env.shared_line(h, pos, line);
  endfunction

  function automatic int sf_port(int unsigned pos);
    return int'(env.shared_targets[pos]);
  endfunction

  // Shared line in media
  function automatic logic [DataW-1:0] sf_media_value(int unsigned pos, longint unsigned line);
    return medias[sf_port(pos)].line_value(env.shared_media_line(line));
  endfunction

  // k-th line of one set
  function automatic longint unsigned sf_set_line(longint unsigned set, int unsigned k);
    return env.shared_set_line(SF_ENTRIES, set, k);
  endfunction

  // Share extents among hosts
  task automatic sf_setup(int unsigned ways, int unsigned extents_per_port);
    logic [MaxHosts-1:0] all_hosts = (MaxHosts'(1) << NUM_HOSTS) - 1;
    bring_up();
    env.setup_shared(ways, extents_per_port, all_hosts);
  endtask

  task automatic sf_make_modified(int h, hpa_line_t addr, logic [DataW-1:0] data);
    env.make_modified(h, addr, data);
  endtask

  task automatic sf_fill(int h, hpa_line_t addr, bit exclusive);
    env.fill_wait(h, addr, exclusive);
  endtask

  // Wait for a tag
  task automatic sf_wait(int h, int tag, output logic [DataW-1:0] data, output bit poison,
                         input string what);
    bit ok;
    host_wait(h, tag, data, poison, ok);
    if (!ok) tb_fail($sformatf("host %0d: %s never completed", h, what));
  endtask

  // Wait with a limit
  task automatic sf_wait_done(int h, int tag, int cycles, output bit done);
    done = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      if (tag >= 0 && hosts[h].done[tag]) begin
        done = 1'b1;
        return;
      end
      @(posedge clk);
    end
    done = (tag >= 0 && hosts[h].done[tag]);
  endtask

  // Wait for idle media
  task automatic sf_media_idle();
    for (int waited = 0; waited < 20000; waited++) begin
      bit busy = 1'b0;
      for (int m = 0; m < int'(NUM_MEDIA); m++) begin
        if (medias[m].pending != 0 || media_awvalid[m] || media_wvalid[m] || media_arvalid[m]) begin
          busy = 1'b1;
        end
      end
      if (!busy) return;
      @(posedge clk);
    end
    tb_fail("media never went idle");
  endtask

  // BIREQs seen by a host
  function automatic longint unsigned sf_bireqs(int h);
    return hosts[h].bireq_seen;
  endfunction

  // Read and compare a line
  task automatic sf_expect_line(int h, hpa_line_t addr, logic [DataW-1:0] expected,
                                string what);
    logic [DataW-1:0] data;
    bit               poison;
    host_read_wait(h, addr, META_NC, data, poison);
    if (poison || data !== expected) begin
      tb_fail($sformatf("host %0d: %s: read of HPA 0x%0x returned poison %0d, data %s expected",
                        h, what, longint'(addr) << LineOffsetW, poison,
                        (data === expected) ? "as" : "not as"));
    end
  endtask

  // Match the BIRSP records
  task automatic sf_check_records(string what, output int matched, output err_rec_t others[$]);
    err_rec_t    recs[$];
    logic [31:0] drops;
    env.cfg_drain_errors(recs);
    env.cfg_read(RegErrDrops, drops);
    tb_check(drops == 0, $sformatf("%s: ERR_DROPS reads %0d, so records were lost", what, drops));
    others.delete();
    foreach (recs[i]) begin
      if (!(recs[i].kind inside {ERR_BI_UNEXPECTED, ERR_BI_POISON})) others.push_back(recs[i]);
    end
    matched = model.check_records(recs);
    $display("[%0d] %s: %0d error records read, %0d matched the model, %0d of other types", cycle,
             what, recs.size(), matched, others.size());
  endtask

  // Fail on other records
  function automatic void sf_no_other_records(string what, err_rec_t others[$]);
    foreach (others[i]) begin
      tb_fail($sformatf("%s: unexpected error record %s host %0d port %0d address 0x%0h", what,
                        others[i].kind.name(), others[i].host, others[i].port, others[i].addr));
    end
  endfunction

  // Check the others against the poison of the listed reads
  // A read marked optional may leave no record, because a read served from dirty
  // data may also read the line back from media.
  function automatic void sf_media_poison_records(string what, err_rec_t others[$],
                                                  int host_q[$], int unsigned pos[$],
                                                  longint unsigned idx[$], bit optional[$]);
    bit used[] = new[pos.size()];
    foreach (others[i]) begin
      int hit = -1;
      foreach (pos[j]) begin
        if (used[j] || others[i].kind != ERR_MEDIA_POISON) continue;
        if (int'(others[i].host) != host_q[j] || int'(others[i].port) != sf_port(pos[j])) continue;
        if (longint'(others[i].addr) != env.shared_media_line(idx[j]) << LineOffsetW) continue;
        hit = j;
        break;
      end
      if (hit < 0) begin
        tb_fail($sformatf("%s: unexpected error record %s host %0d port %0d address 0x%0h", what,
                          others[i].kind.name(), others[i].host, others[i].port, others[i].addr));
      end else begin
        used[hit] = 1'b1;
      end
    end
    foreach (pos[j]) begin
      if (!used[j] && !optional[j]) begin
        tb_fail($sformatf("%s: no ERR_MEDIA_POISON record for host %0d, line %0d at position %0d",
                          what, host_q[j], idx[j], pos[j]));
      end
    end
  endfunction
