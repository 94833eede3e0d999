// BIRSP timing and strays

// Answers meeting a set write
task automatic test_sf_birsp_same_cycle();
  longint unsigned sets;
  media_all(2, 10, 0, 1'b1);
  sf_setup(2, 6);
  sets = env.sf_sets(SF_ENTRIES);
  if (3 * sets > env.shared_lines) tb_fail($sformatf("%0d sets do not fit the region", sets));
  for (int round = 0; round < 32; round++) begin
    int               delay = round % 16;
    longint unsigned  base = longint'(round % 8);
    longint unsigned  other = base + sets;
    int unsigned      pos = round % 2;
    logic [DataW-1:0] data;
    bit               poison;
    int               tag_ex;
    int               tag_sh;
    int               tag_third;
    sf_fill(0, sf_line(0, pos, base), round % 3 != 2);
    if (round % 3 == 1) begin
      void'(host_cache_write(0, sf_line(0, pos, base), random_line(), random_mask()));
    end
    hosts[0].bi_delay_min = delay;
    hosts[0].bi_delay_max = delay;
    host_read(1, sf_line(1, pos, base), META_E, tag_ex);
    wait_cycles(round / 16);
    host_read(2, sf_line(2, pos, other), META_S, tag_sh);
    wait_cycles(delay % 4);
    host_read(3 % NUM_HOSTS, sf_line(3 % NUM_HOSTS, pos, other + sets), META_S, tag_third);
    sf_wait(1, tag_ex, data, poison, "exclusive read");
    sf_wait(2, tag_sh, data, poison, "read of the same set");
    sf_wait(3 % NUM_HOSTS, tag_third, data, poison, "read of the same set");
    $display("[%0d] round %0d: answer after %0d cycles", cycle, round, delay);
  end
  hosts[0].bi_delay_min = 0;
  hosts[0].bi_delay_max = 8;
  hosts_wait_idle();
endtask

  // Send one BIRSP
  task automatic sf_inject(int h, host_birsp_t rsp);
    hosts[h].birsp_inject.push_back(rsp);
    wait_cycles(40);
  endtask

// Unexpected BIRSPs
task automatic test_sf_birsp_unexpected();
  err_rec_t         recs[$];
  int               unexpected = 0;
  int               wanted = 0;
  int               other_home = (NUM_MEDIA > 1) ? 1 : 0;
  host_birsp_t      rsp;
  logic [DataW-1:0] data;
  bit               poison;
  media_all(5, 20, 0, 1'b1);
  sf_setup(default_ways(), 1);
  env.cfg_drain_errors(recs);

  // A clean and a dirty answer with ids that no BI has used, and a slot id
  // above the engine's slots, one at a time so no record meets a full register
  rsp.id = BiIdW'(3);
  rsp.dirty = 1'b0;
  rsp.poison = 1'b0;
  rsp.data = random_line();
  sf_inject(1, rsp);
  rsp.id = BiIdW'((other_home << BiSlotW) | 7);
  rsp.dirty = 1'b1;
  sf_inject(2, rsp);
  rsp.id = BiIdW'(13);
  rsp.dirty = 1'b0;
  sf_inject(1, rsp);
  wanted += 3;

  // A second answer to a BI that has already been answered. The host model
  // does not keep the id of an answered BI, so the test sends the first four
  // ids of the line's home, none of which is open.
  sf_fill(0, sf_line(0, 0, 4), 1'b0);
  hosts[0].bi_delay_min = 0;
  hosts[0].bi_delay_max = 0;
  host_read_wait(1, sf_line(1, 0, 4), META_E, data, poison);
  tb_check(hosts[0].birsp_cycle.exists(sf_line(0, 0, 4)),
           "host 0 got no BI for the exclusive read");
  wait_cycles(40);
  for (int slot = 0; slot < 4; slot++) begin
    rsp.id = BiIdW'((sf_port(0) << BiSlotW) | slot);
    sf_inject(0, rsp);
  end
  wanted += 4;

  // Home outside the build
  if (NUM_MEDIA < 16) begin
    rsp.id = BiIdW'((15 << BiSlotW) | 1);
    sf_inject(3 % NUM_HOSTS, rsp);
  end

  // Credits and records back
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    tb_check(hosts[h].birsp_credits_held == 4,
             $sformatf("host %0d holds %0d BIRSP credits, not 4", h,
                       hosts[h].birsp_credits_held));
  end
  env.cfg_drain_errors(recs);
  foreach (recs[i]) begin
    if (recs[i].kind == ERR_BI_UNEXPECTED) unexpected++;
    else tb_fail($sformatf("unexpected error record type %s", recs[i].kind.name()));
  end
  $display("[%0d] %0d ERR_BI_UNEXPECTED records for %0d stray answers", cycle, unexpected,
           wanted);
  tb_check(unexpected >= wanted && unexpected <= wanted + 1,
           $sformatf("%0d ERR_BI_UNEXPECTED records, expected %0d", unexpected, wanted));

  // The filter still works
  for (int n = 0; n < 8; n++) begin
    sf_make_modified(n % NUM_HOSTS, sf_line(n % NUM_HOSTS, 0, 8 + n), random_line());
    host_read_wait((n + 1) % NUM_HOSTS, sf_line((n + 1) % NUM_HOSTS, 0, 8 + n), META_S, data,
                   poison);
    tb_check(!poison, "read after the stray answers poisoned");
  end
  hosts_wait_idle();
endtask

// Builds without the filter
task automatic test_sf_no_filter();
  host_birsp_t rsp;
  setup_default();
  wait_cycles(50);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    tb_check(hosts[h].birsp_credits_held == 4,
             $sformatf("host %0d holds %0d BIRSP credits after reset, not 4", h,
                       hosts[h].birsp_credits_held));
    rsp.id = BiIdW'(h);
    rsp.dirty = h % 2;
    rsp.poison = 1'b0;
    rsp.data = random_line();
    for (int n = 0; n < 6; n++) hosts[h].birsp_inject.push_back(rsp);
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      begin
        host_mix(hh, 2, 1, 1);
        host_stream(hh, 200);
      end
    join_none
  end
  wait fork;
  hosts_wait_idle();
  wait_cycles(40);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    tb_check(hosts[h].bireq_seen == 0, $sformatf("host %0d got a BIREQ", h));
    tb_check(hosts[h].birsp_credits_held == 4,
             $sformatf("host %0d holds %0d BIRSP credits after stray answers, not 4", h,
                       hosts[h].birsp_credits_held));
  end
endtask
