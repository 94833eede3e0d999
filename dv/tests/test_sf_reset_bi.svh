// Reset with BIs in flight

  // Fill shared lines of one home
  task automatic sfr_fill(int h, int unsigned pos, int unsigned lines);
    for (int k = 0; k < int'(lines); k++) sf_fill(h, sf_line(h, pos, k), 1'b0);
  endtask

  // Write the lines from host h
  task automatic sfr_write(int h, int unsigned pos, int unsigned lines);
    for (int k = 0; k < int'(lines); k++) begin
      int tag;
      host_write(h, sf_line(h, pos, k), random_line(), tag);
    end
  endtask

  // Wait for BIREQs
  task automatic sfr_wait_bireqs(int h, longint unsigned count, string what);
    for (int waited = 0; hosts[h].bireq_seen < count; waited++) begin
      if (waited > 4000) begin
        tb_fail($sformatf("%s: host %0d saw %0d BIREQs, not %0d", what, h, hosts[h].bireq_seen,
                          count));
        return;
      end
      @(posedge clk);
    end
  endtask

task automatic test_sf_reset_bi();
  int unsigned     lines = 8;
  int unsigned     ways = (default_ways() > 4) ? 4 : default_ways();
  longint unsigned bireq_base[MaxHosts];
  longint unsigned sent[2];

  if (!FEATURE_SF || NUM_HOSTS < 4 || ways < 2) begin
    tb_fail("sf_reset_bi needs the snoop filter, four hosts and two ways");
    return;
  end

  // One BIREQ credit
  host_credits(0, 64, 64, 1);
  reset_dut();
  media_all(5, 20, 0, 1'b1);
  sf_setup(ways, 1);
  sfr_fill(0, 0, lines);
  sfr_fill(2, 1, lines);
  sfr_fill(3, 1, lines);

  // Write with answers held
  env.bi_hold(2, 1'b1);
  env.bi_hold(3, 1'b1);
  for (int h = 0; h < 4; h++) bireq_base[h] = hosts[h].bireq_seen;
  hosts[0].withhold_pct = 100;
  sfr_write(1, 0, lines);
  sfr_write(1, 1, lines);
  sfr_wait_bireqs(0, bireq_base[0] + 1, "one credit");
  sfr_wait_bireqs(2, bireq_base[2] + lines, "held answers");
  sfr_wait_bireqs(3, bireq_base[3] + lines, "held answers");
  wait_cycles(50);
  tb_check(hosts[0].bireq_seen == bireq_base[0] + 1,
           $sformatf("host 0 took %0d BIREQs on one credit",
                     hosts[0].bireq_seen - bireq_base[0]));

  // Release hosts, reset
  sent[0] = hosts[2].birsp_sent;
  sent[1] = hosts[3].birsp_sent;
  env.bi_hold(2, 1'b0);
  @(posedge clk);
  env.bi_hold(3, 1'b0);
  while (hosts[2].birsp_sent == sent[0]) @(posedge clk);
  wait_cycles(9);
  host_credits(0, 64, 64, 64);
  $display("[%0d] reset with %0d BIREQs for host 0 behind its credit, %0d and %0d of %0d %s",
           cycle, lines - 1, hosts[2].birsp_sent - sent[0], hosts[3].birsp_sent - sent[1], lines,
           "answers sent");
  reset_dut();
  hosts[0].withhold_pct = 0;

  // Run again, read back
  media_all(5, 20, 0, 1'b1);
  sf_setup(ways, 1);
  sfr_fill(0, 0, lines);
  sfr_fill(2, 1, lines);
  sfr_fill(3, 1, lines);
  sfr_write(1, 0, lines);
  sfr_write(1, 1, lines);
  hosts_wait_idle();
  for (int pos = 0; pos < 2; pos++) begin
    for (int k = 0; k < int'(lines); k++) begin
      logic [DataW-1:0] data;
      bit               poison;
      host_read_wait(3, sf_line(3, pos, k), META_NC, data, poison);
      tb_check(!poison, $sformatf("read back of line %0d at position %0d poisoned", k, pos));
    end
  end
  $display("[%0d] traffic after the reset done", cycle);
endtask
