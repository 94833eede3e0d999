// Crossing writebacks

task automatic test_sf_crossing_writeback();
  media_all(10, 50, 10, 1'b1);
  sf_setup(default_ways(), 1);

  for (int round = 0; round < 16; round++) begin
    int               g = round % int'(NUM_HOSTS);
    int               h = (g + 1) % int'(NUM_HOSTS);
    int               i = (g + 2) % int'(NUM_HOSTS);
    int unsigned      pos = round % default_ways();
    longint unsigned  line = longint'(round % 5) + 1;
    int               offset = (round % 8) - 3;
    logic [DataW-1:0] owned = random_line();
    logic [DataW-1:0] written = random_line();
    logic [DataW-1:0] data;
    bit               poison;
    int               tag_wb;
    int               tag_wr;
    int               tag_rd;
    bit               crossed;

    sf_make_modified(g, sf_line(g, pos, line), owned);
    hosts[g].bi_delay_min = 0;
    hosts[g].bi_delay_max = (round % 3) * 4;

    // Hold g's requests at its port in odd rounds, so the writeback can reach the
    // home after g has answered the BI
    if (round % 2 == 1) hosts[g].stall_pct = 90;

    // Writeback and write in order
    if (offset < 0) begin
      host_write(h, sf_line(h, pos, line), written, tag_wr);
      wait_cycles(-offset);
      host_writeback(g, sf_line(g, pos, line), round % 4 == 3, '1, tag_wb);
    end else begin
      host_writeback(g, sf_line(g, pos, line), round % 4 == 3, '1, tag_wb);
      wait_cycles(offset);
      host_write(h, sf_line(h, pos, line), written, tag_wr);
    end
    host_read(i, sf_line(i, pos, line), META_S, tag_rd);
    hosts[g].stall_pct = 0;

    sf_wait(g, tag_wb, data, poison, "writeback");
    tb_check(!poison, $sformatf("round %0d: writeback poisoned", round));
    sf_wait(h, tag_wr, data, poison, "write");
    tb_check(!poison, $sformatf("round %0d: write poisoned", round));
    sf_wait(i, tag_rd, data, poison, "read behind");
    tb_check(!poison && (data === written || data === owned),
             $sformatf("round %0d: read behind returned neither the write nor the writeback",
                       round));

    // A stale writeback is never written, so the write is always the line's last value
    crossed = hosts[g].birsp_dirty.exists(sf_line(g, pos, line)) &&
              hosts[g].birsp_cycle[sf_line(g, pos, line)] >= hosts[g].sent_cycle[tag_wb];
    sf_expect_line(i, sf_line(i, pos, line), written, "after the write and the writeback");
    hosts[g].birsp_dirty.delete(sf_line(g, pos, line));
    $display("[%0d] round %0d: writeback of host %0d %s host %0d's write (offset %0d)", cycle,
             round, g, crossed ? "crossed" : "did not cross", h, offset);
  end
  hosts_wait_idle();
endtask
