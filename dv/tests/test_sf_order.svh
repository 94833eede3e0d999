// Shared ops on one line

// Same-cycle shared reads
task automatic test_sf_p2_events();
  media_all(1, 20, 0, 1'b1);
  sf_setup(default_ways(), 1);
  for (int round = 0; round < 24; round++) begin
    int unsigned     pos = round % default_ways();
    longint unsigned line = longint'(round % 6);
    for (int h = 0; h < 3; h++) begin
      int tag;
      host_read(h % NUM_HOSTS, sf_line(h % NUM_HOSTS, pos, line), META_S, tag);
    end
    // The writer is not one of the readers, so no host caches a fill that is
    // older than its own write
    if (round >= 8) begin
      int tag;
      int writer = 3 % NUM_HOSTS;
      wait_cycles(round % 3);
      host_write(writer, sf_line(writer, pos, line), random_line(), tag);
      if (round >= 16) host_read(writer, sf_line(writer, pos, line), META_E, tag);
    end
    hosts_wait_idle(5000);
    $display("[%0d] round %0d done", cycle, round);
  end
endtask

// Write after every holder answers
task automatic test_sf_write_after_holders();
  media_all(5, 30, 0, 1'b1);
  sf_setup(default_ways(), 1);
  for (int round = 0; round < 9; round++) begin
    int               h = round % int'(NUM_HOSTS);
    int unsigned      pos = round % default_ways();
    longint unsigned  line = longint'(round) + 3;
    int               kind = round % 3;
    logic [DataW-1:0] data;
    bit               poison;
    int               tag;
    longint           done_cycle;

    // Slow copies everywhere
    for (int g = 0; g < int'(NUM_HOSTS); g++) begin
      if (g == h) continue;
      sf_fill(g, sf_line(g, pos, line), 1'b0);
      hosts[g].bireq_cycle.delete(sf_line(g, pos, line));
      hosts[g].bi_delay_min = 40 + 20 * g;
      hosts[g].bi_delay_max = 60 + 30 * g;
    end
    case (kind)
      0: host_write(h, sf_line(h, pos, line), random_line(), tag);
      1: host_write_partial(h, sf_line(h, pos, line), random_line(), random_mask(), tag);
      default: host_read(h, sf_line(h, pos, line), META_E, tag);
    endcase
    sf_wait(h, tag, data, poison, "request against other holders");
    done_cycle = hosts[h].rsp_cycle[tag];
    for (int g = 0; g < int'(NUM_HOSTS); g++) begin
      hpa_line_t addr = sf_line(g, pos, line);
      if (g == h) continue;
      hosts[g].bi_delay_min = 0;
      hosts[g].bi_delay_max = 8;
      if (!hosts[g].bireq_cycle.exists(addr) || !hosts[g].birsp_cycle.exists(addr) ||
          hosts[g].birsp_cycle[addr] < hosts[g].bireq_cycle[addr]) begin
        tb_fail($sformatf("round %0d: holder %0d got no BI before host %0d's response", round,
                          g, h));
      end else if (hosts[g].birsp_cycle[addr] >= done_cycle) begin
        tb_fail($sformatf("round %0d: host %0d answered at cycle %0d, after host %0d's response at %0d",
                          round, g, hosts[g].birsp_cycle[addr], h, done_cycle));
      end
    end
    $display("[%0d] round %0d: %s of host %0d completed after every holder answered", cycle,
             round, kind == 0 ? "write" : (kind == 1 ? "partial write" : "exclusive read"), h);
  end
  hosts_wait_idle();
endtask

// RD E behind a BI write
task automatic test_sf_read_behind_bi_write();
  media_all(5, 30, 0, 1'b1);
  sf_setup(default_ways(), 1);
  for (int round = 0; round < 6; round++) begin
    int               k = 1;
    int               g = 2;
    int               h = 0;
    int unsigned      pos = round % default_ways();
    longint unsigned  line = longint'(round) + 1;
    logic [DataW-1:0] written = random_line();
    logic [DataW-1:0] data;
    bit               poison;
    bit               done;
    int               tag_wr;
    int               tag_rd;
    longint           released;
    if (round % 2 == 0) sf_fill(k, sf_line(k, pos, line), 1'b1);
    else sf_make_modified(k, sf_line(k, pos, line), random_line());
    env.bi_hold(k, 1'b1);
    host_write(g, sf_line(g, pos, line), written, tag_wr);
    wait_cycles(2 + round);
    host_read(h, sf_line(h, pos, line), round < 3 ? META_E : META_S, tag_rd);
    sf_wait_done(h, tag_rd, 300, done);
    tb_check(!done, $sformatf("round %0d: read served while the write waited on a BI", round));
    released = cycle;
    env.bi_hold(k, 1'b0);
    sf_wait(h, tag_rd, data, poison, "read behind the write");
    tb_check(!poison && data === written,
             $sformatf("round %0d: read behind the write did not return its data", round));
    tb_check(hosts[h].rsp_cycle[tag_rd] > hosts[k].birsp_cycle[sf_line(k, pos, line)] &&
             hosts[k].birsp_cycle[sf_line(k, pos, line)] >= released,
             $sformatf("round %0d: read answered before the holder's BI answer", round));
    sf_wait(g, tag_wr, data, poison, "write");
    $display("[%0d] round %0d: read behind the write served after the BI answer", cycle, round);
  end
  hosts_wait_idle();
endtask
