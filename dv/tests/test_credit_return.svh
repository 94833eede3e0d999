// Idle credit return

  // Wait for every credit
  task automatic cr_quiet();
    hosts_wait_idle(20000);
    for (int waited = 0; waited < 2000; waited++) begin
      bit busy = 1'b0;
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        if (hosts[h].req_credits_held != REQ_CREDITS || hosts[h].birsp_credits_held != 4 ||
            hosts[h].issue_q.size() != 0 || hosts[h].birsp_inject.size() != 0) busy = 1'b1;
      end
      for (int m = 0; m < int'(NUM_MEDIA); m++) begin
        if (medias[m].pending != 0 || media_awvalid[m] || media_wvalid[m] || media_arvalid[m]) begin
          busy = 1'b1;
        end
      end
      if (!busy) break;
      @(posedge clk);
    end
    wait_cycles(8);
  endtask

  task automatic test_credit_return();
    longint unsigned req_before;
    longint unsigned birsp_before;
    int unsigned     sent_req = 0;
    int unsigned     sent_birsp = 0;
    err_rec_t        recs[$];

    u_watchdog.set_limit(100000);
    media_all(20, 20, 0, 1'b0);
    setup_default();
    cr_quiet();
    req_before = pm_exact_req_checked;
    birsp_before = pm_exact_birsp_checked;
    pm_credit_exact = 1'b1;
    $display("[%0d] checking every REQ and BIRSP credit at t + 2", cycle);

    // Single reads and writes
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      for (int i = 0; i < 4; i++) begin
        int               tag;
        logic [DataW-1:0] data;
        bit               poison;
        bit               ok;
        hpa_line_t        addr = hosts[h].random_addr();
        if (i % 2 == 0) host_read(h, addr, META_NC, tag);
        else host_write(h, addr, random_line(), tag);
        host_wait(h, tag, data, poison, ok);
        tb_check(ok, $sformatf("host %0d: request of tag 0x%03x not answered", h, tag));
        sent_req++;
        cr_quiet();
      end
    end

    // One request per cycle to distinct homes, so decode never stalls
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      int burst = (NUM_MEDIA < 4) ? NUM_MEDIA : 4;
      for (int pos = 0; pos < burst; pos++) begin
        int tag;
        host_read(h, line_at(h, 0, pos, 8 + h), META_NC, tag);
        sent_req++;
      end
      cr_quiet();
    end
    $display("[%0d] %0d REQs sent one at a time and in bursts", cycle, sent_req);

    // Spaced unexpected BIRSPs
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      for (int i = 0; i < 2; i++) begin
        host_birsp_t rsp;
        rsp.id = BiIdW'(3 + i);
        rsp.dirty = 1'b0;
        rsp.poison = 1'b0;
        rsp.data = '0;
        env.inject_birsp(h, rsp);
        sent_birsp++;
        cr_quiet();
      end
    end
    pm_credit_exact = 1'b0;
    $display("[%0d] %0d stray BIRSPs sent", cycle, sent_birsp);

    // Every credit compared
    tb_check(pm_exact_req_checked - req_before == sent_req,
             $sformatf("%0d REQ credits checked at t + 2, %0d REQs sent",
                       pm_exact_req_checked - req_before, sent_req));
    tb_check(pm_exact_birsp_checked - birsp_before == sent_birsp,
             $sformatf("%0d BIRSP credits checked at t + 2, %0d BIRSPs sent",
                       pm_exact_birsp_checked - birsp_before, sent_birsp));
    cfg_drain_errors(recs);
  endtask
