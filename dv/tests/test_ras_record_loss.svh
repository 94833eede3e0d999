// Record loss at full queues

task automatic test_ras_record_loss();
  longint unsigned requests = 1500;
  longint unsigned expected = 0;
  longint unsigned poison_before[MaxHosts];
  err_rec_t        recs[$];
  logic [31:0]     drops;
  int unsigned     kinds[err_type_e];

  if (NUM_HOSTS < 2) begin
    tb_fail("the record-loss test needs at least two hosts");
    return;
  end
  u_watchdog.set_limit(200000);
  media_all(20, 20, 0, 1'b1);
  setup_default();

  // Poison and fail every region
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    bit writer = (h >= int'(NUM_HOSTS) / 2);
    for (int p = 0; p < int'(dec_info[h][0].ways); p++) begin
      int     port = int'(dec_info[h][0].targets[p]);
      longint first = longint'(dec_info[h][0].dpa_base >> LineOffsetW);
      longint lines = longint'(dec_info[h][0].size / dec_info[h][0].ways) >> LineOffsetW;
      for (longint l = first; l < first + lines; l++) begin
        if (writer) media_write_error(port, l, 1'b1);
        else media_poison(port, l, MEDIA_POISON);
      end
    end
    host_mix(h, writer ? 0 : 1, writer ? 1 : 0, 0);
    hosts[h].max_in_flight = 256;
    poison_before[h] = hosts[h].poison_seen;
  end
  qr_expect_reg(RegErrLevel, 0, '1, "ERR_LEVEL before the flood");
  qr_expect_reg(RegErrDrops, 0, '1, "ERR_DROPS before the flood");
  qr_rb_error_cycles = 0;
  qr_r_errors = 0;
  qr_b_errors = 0;

  // Flood and settle
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, requests);
    join_none
  end
  wait fork;
  hosts_wait_idle();
  wait_cycles(200);
  for (int h = 0; h < int'(NUM_HOSTS); h++) expected += hosts[h].poison_seen - poison_before[h];
  $display("[%0d] %0d R errors and %0d B errors at media, %0d cycles with both, %0d poisoned responses",
           cycle, qr_r_errors, qr_b_errors, qr_rb_error_cycles, expected);
  tb_check(qr_rb_error_cycles >= 100,
           $sformatf("only %0d cycles had an R error and a B error together", qr_rb_error_cycles));
  tb_check(expected == qr_r_errors + qr_b_errors,
           $sformatf("%0d poisoned responses for %0d media errors", expected,
                     qr_r_errors + qr_b_errors));

  // Read kept and lost records
  cfg_drain_errors(recs);
  cfg_read(RegErrDrops, drops);
  foreach (recs[i]) begin
    if (kinds.exists(recs[i].kind)) kinds[recs[i].kind]++;
    else kinds[recs[i].kind] = 1;
    tb_check(recs[i].source == SRC_MEDIA &&
             recs[i].kind inside {ERR_MEDIA_POISON, ERR_MEDIA_WRITE},
             $sformatf("record %0d: source %0d type %0d, not a media poison or write record", i,
                       recs[i].source, recs[i].kind));
  end
  $display("[%0d] %0d records kept (%0d poison, %0d write), ERR_DROPS %0d, %0d records made",
           cycle, recs.size(), kinds.exists(ERR_MEDIA_POISON) ? kinds[ERR_MEDIA_POISON] : 0,
           kinds.exists(ERR_MEDIA_WRITE) ? kinds[ERR_MEDIA_WRITE] : 0, drops, expected);
  tb_check(recs.size() >= 32, $sformatf("%0d records kept, less than a full FIFO", recs.size()));
  tb_check(longint'(drops) == longint'(expected) - longint'(recs.size()),
           $sformatf("ERR_DROPS %0d, expected %0d records made less %0d kept = %0d", drops,
                     expected, recs.size(), longint'(expected) - longint'(recs.size())));
  qr_expect_reg(RegErrLevel, 0, '1, "ERR_LEVEL after draining");
endtask
