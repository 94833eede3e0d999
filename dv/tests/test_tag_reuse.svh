// Tag reuse on response

// Check drained records
task automatic tag_reuse_records(ref int unsigned checked);
  err_rec_t    recs[$];
  logic [31:0] drops;
  cfg_drain_errors(recs);
  cfg_read(RegErrDrops, drops);
  tb_check(drops == 0, $sformatf("%0d error records dropped", drops));
  foreach (recs[i]) begin
    int hit = -1;
    if (recs[i].kind != ERR_TAG_DUPLICATE) begin
      tb_fail($sformatf("unexpected error record of type %s", recs[i].kind.name()));
      continue;
    end
    foreach (model.dup_records[j]) begin
      if (model.dup_records[j].host == int'(recs[i].host) &&
          model.dup_records[j].tag == int'(recs[i].tag) &&
          model.dup_records[j].addr == longint'(recs[i].addr) &&
          recs[i].source == SRC_HOST_PORT && recs[i].port == 0) begin
        hit = j;
        break;
      end
    end
    if (hit < 0) begin
      tb_fail($sformatf("ERR_TAG_DUPLICATE source %s host %0d tag 0x%03x port %0d address 0x%0h matches no dropped request",
                        recs[i].source.name(), recs[i].host, recs[i].tag, recs[i].port,
                        recs[i].addr));
    end else begin
      model.dup_records.delete(hit);
      checked++;
    end
  end
  foreach (model.dup_records[j]) begin
    tb_fail($sformatf("no ERR_TAG_DUPLICATE record for host %0d tag 0x%03x address 0x%0h",
                      model.dup_records[j].host, model.dup_records[j].tag,
                      model.dup_records[j].addr));
  end
  model.dup_records.delete();
endtask

// Reused tags on shared lines
task automatic tag_reuse_shared(int unsigned ops);
  int unsigned         ways = (default_ways() > 4) ? 4 : default_ways();
  logic [MaxHosts-1:0] all_hosts = (MaxHosts'(1) << NUM_HOSTS) - 1;
  longint unsigned     reads = 0;
  longint unsigned     writebacks = 0;
  longint unsigned     reused_before = model.count_same_cycle_reuse;
  int                  bireqs_before = model.count_bireq;
  int                  stale_before = model.count_stale_wb;

  media_all(1, 30, 10, 1'b1);
  env.setup_shared(ways, 1, all_hosts);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hosts[h].reuse_lines.delete();
    for (int unsigned p = 0; p < ways; p++) begin
      for (int unsigned k = 0; k < 6; k++) hosts[h].reuse_lines.push_back(env.shared_line(h, p, k));
    end
    hosts[h].reuse_shared_read_count = 0;
    hosts[h].reuse_writeback_count = 0;
    hosts[h].reuse_pct = 70;
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, ops);
    join_none
  end
  wait fork;
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hosts[h].reuse_pct = 0;
    hosts[h].reuse_lines.delete();
  end
  hosts_wait_idle();

  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    $display("[%0d] host %0d: %0d tags taken again by shared reads, %0d by writebacks", cycle, h,
             hosts[h].reuse_shared_read_count, hosts[h].reuse_writeback_count);
    reads += hosts[h].reuse_shared_read_count;
    writebacks += hosts[h].reuse_writeback_count;
  end
  $display("[%0d] shared reuse done: %0d shared reads, %0d writebacks, %0d BIREQs, %0d stale writebacks, %0d requests taken as new by the model",
           cycle, reads, writebacks, model.count_bireq - bireqs_before,
           model.count_stale_wb - stale_before, model.count_same_cycle_reuse - reused_before);
  tb_check(reads >= 20 * NUM_HOSTS && writebacks >= 5 * NUM_HOSTS,
           $sformatf("too few tags taken again on shared lines (%0d reads, %0d writebacks)",
                     reads, writebacks));
  tb_check(model.count_bireq > bireqs_before, "no BIREQ during the shared reuse");
endtask

task automatic test_tag_reuse();
  int unsigned ops = 800;
  int unsigned rounds = 6;
  int unsigned records = 0;
  int unsigned dups_sent = 0;
  int unsigned one_before[2] = '{0, 0};
  longint unsigned reuse_total[2] = '{0, 0};
  void'($value$plusargs("OPS=%d", ops));

  media_all(1, 30, 10, 1'b1);
  setup_default();

  // Reuse tags on every host
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    host_mix(h, 2, 1, 1);
    hosts[h].max_in_flight = 96;
    hosts[h].reuse_pct = 70;
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, ops);
    join_none
  end
  wait fork;
  for (int h = 0; h < int'(NUM_HOSTS); h++) hosts[h].reuse_pct = 0;
  hosts_wait_idle();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    $display("[%0d] host %0d: %0d tags taken again beside an NDR, %0d beside a DRS", cycle, h,
             hosts[h].reuse_ndr_count, hosts[h].reuse_drs_count);
    tb_check(hosts[h].reuse_ndr_count >= 20 && hosts[h].reuse_drs_count >= 20,
             $sformatf("host %0d: too few tags taken again (%0d NDR, %0d DRS)", h,
                       hosts[h].reuse_ndr_count, hosts[h].reuse_drs_count));
  end
  tag_reuse_records(records);
  tb_check(model.count_duplicates == 0,
           $sformatf("model dropped %0d requests as duplicates in the streams",
                     model.count_duplicates));
  $display("[%0d] same-cycle streams done, %0d requests taken as new by the model", cycle,
           model.count_same_cycle_reuse);

  // Send a request one cycle before the response of its tag leaves, one host at a
  // time beside reusing streams of the others
  media_all(1, 10, 0, 1'b1);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    lpc_host_state st = hosts[h];
    int unsigned   delay[2] = '{1, 1};

    // Use up NDR and DRS credits
    st.hold_ndr = 1'b1;
    st.hold_drs = 1'b1;
    while (st.ndr_credits_device != 0 || st.drs_credits_device != 0) begin
      int tags[$];
      for (int i = 0; i < int'(st.ndr_credits_device); i++) begin
        int tag;
        host_write(h, st.random_addr(), random_line(), tag);
        tags.push_back(tag);
      end
      for (int i = 0; i < int'(st.drs_credits_device); i++) begin
        int tag;
        host_read(h, st.random_addr(), META_NC, tag);
        tags.push_back(tag);
      end
      foreach (tags[i]) begin
        logic [DataW-1:0] data;
        bit               poison;
        bit               ok;
        host_wait(h, tags[i], data, poison, ok);
      end
      wait_cycles(4);
    end
    $display("[%0d] host %0d: device holds no NDR or DRS credit", cycle, h);

    for (int other = 0; other < int'(NUM_HOSTS); other++) begin
      if (other == h) continue;
      hosts[other].reuse_pct = 70;
      fork
        automatic int hh = other;
        host_stream(hh, 150);
      join_none
    end

    for (int round = 0; round < int'(rounds); round++) begin
      bit               on_drs = (round % 2) == 1;
      int               tag;
      host_req_t        dup;
      logic [DataW-1:0] data;
      bit               poison;
      bit               ok;
      longint           gap;

      // Queue, answer, one credit
      if (on_drs) host_read(h, st.random_addr(), META_NC, tag);
      else host_write(h, st.random_addr(), random_line(), tag);
      wait_cycles(120);
      tb_check(!st.done[tag], $sformatf("host %0d: tag 0x%03x answered without a credit", h,
                                        tag));
      dup.opcode = opcode_e'($urandom_range(0, 2));
      dup.meta = META_NC;
      dup.addr = st.random_addr();
      dup.tag = TagW'(tag);
      dup.mask = random_mask();
      dup.data = random_line();
      st.arm(dup, on_drs, delay[on_drs]);
      if (on_drs) st.drs_release++;
      else st.ndr_release++;
      dups_sent++;

      // Expect one response
      host_wait(h, tag, data, poison, ok);
      tb_check(ok && !poison, $sformatf("host %0d: tag 0x%03x failed", h, tag));
      while (st.armed_valid) @(clk_tick);

      // Aim earlier when the response came before the second REQ was due
      if (st.armed_dropped) begin
        $display("[%0d] host %0d: %s tag 0x%03x credit at %0d, response at %0d before the second REQ, dropped",
                 cycle, h, on_drs ? "DRS" : "NDR", tag, st.armed_credit_cycle,
                 st.rsp_cycle[tag]);
        dups_sent--;
        delay[on_drs] = (st.rsp_cycle[tag] - st.armed_credit_cycle > 1) ?
                        int'(st.rsp_cycle[tag] - st.armed_credit_cycle) - 1 : 1;
        continue;
      end
      gap = st.rsp_cycle[tag] - st.armed_sent_cycle;
      $display("[%0d] host %0d: %s tag 0x%03x credit at %0d, second REQ at %0d, response at %0d",
               cycle, h, on_drs ? "DRS" : "NDR", tag, st.armed_credit_cycle,
               st.armed_sent_cycle, st.rsp_cycle[tag]);
      tb_check(gap >= 1, $sformatf("host %0d: second REQ of tag 0x%03x not before the response",
                                   h, tag));
      if (gap == 1) one_before[on_drs]++;
      else if (gap > 1) delay[on_drs] += int'(gap) - 1;
    end

    // Return credits and check
    st.hold_ndr = 1'b0;
    st.hold_drs = 1'b0;
    wait fork;
    for (int other = 0; other < int'(NUM_HOSTS); other++) hosts[other].reuse_pct = 0;
    hosts_wait_idle();
    tag_reuse_records(records);
  end

  // Reuse tags on shared lines
  if (FEATURE_SF) tag_reuse_shared(ops);
  else $display("[%0d] no snoop filter in this build, shared reuse left out", cycle);

  // Totals
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    reuse_total[0] += hosts[h].reuse_ndr_count;
    reuse_total[1] += hosts[h].reuse_drs_count;
  end
  $display("[%0d] %0d tags taken again beside an NDR, %0d beside a DRS", cycle, reuse_total[0],
           reuse_total[1]);
  $display("[%0d] %0d second REQs one cycle before an NDR, %0d before a DRS, of %0d sent", cycle,
           one_before[0], one_before[1], dups_sent);
  $display("[%0d] %0d ERR_TAG_DUPLICATE records matched, model: %0d duplicates, %0d reused", cycle,
           records, model.count_duplicates, model.count_same_cycle_reuse);
  tb_check(one_before[0] >= NUM_HOSTS && one_before[1] >= NUM_HOSTS,
           "too few second REQs exactly one cycle before the response");
  tb_check(model.count_duplicates == dups_sent && records == dups_sent,
           $sformatf("%0d duplicates sent, model dropped %0d, %0d records", dups_sent,
                     model.count_duplicates, records));
endtask
