// Release of shared extents

  // Shared extent index
  function automatic int unsigned sf_extent(int unsigned pos);
    return sf_port(pos) * MEDIA_EXTENTS + int'(env.shared_dpa >> EXTENT_SHIFT);
  endfunction

  // No line kept after release
  task automatic sf_check_no_copies(int h, int unsigned count, string what);
    for (int unsigned n = 0; n < count; n++) begin
      hpa_line_t addr = sf_line(h, 0, n);
      if (hosts[h].line_state.exists(addr)) begin
        tb_fail($sformatf("host %0d: %s: line %0d still cached", h, what, n));
      end
    end
  endtask

  // Release and give to host h
  task automatic sf_release_and_reuse(int h, int unsigned lines, bit expect_busy_uncommit);
    mb_rc_e      rc;
    dec_status_e status;
    cfg_release_extent(sf_extent(0), 1, rc);
    tb_check(rc == MB_RC_OK, $sformatf("RELEASE_EXTENT returned %s", rc.name()));
    $display("[%0d] shared extent %0d released", cycle, sf_extent(0));
    if (expect_busy_uncommit) begin
      cfg_uncommit_decoder(0, 1, status);
      tb_check(status == DEC_ST_SHARED_BUSY || status == DEC_ST_OK,
               $sformatf("uncommit during the sanitize returned %s", status.name()));
      tb_check(status == DEC_ST_SHARED_BUSY,
               "decoder of a host with cached shared lines uncommitted before the extent was FREE");
    end
    cfg_wait_extent_free(sf_extent(0));
    $display("[%0d] shared extent FREE", cycle);
    cfg_add_extent(sf_extent(0), 1, MaxHosts'(1) << h, 1'b0, rc);
    tb_check(rc == MB_RC_OK, $sformatf("ADD_EXTENT to host %0d returned %s", h, rc.name()));
    for (int unsigned n = 0; n < lines; n++) begin
      sf_expect_line(h, sf_line(h, 0, n), '0, "new owner of a sanitized shared extent");
    end
    $display("[%0d] new owner read %0d lines of zeros", cycle, lines);
  endtask

// Release with copies
task automatic test_sf_release_in_flight();
  int               tags[$];
  int               wb_tag;
  logic [DataW-1:0] data;
  bit               poison;
  media_all(5, 20, 0, 1'b1);
  sf_setup(1, 1);

  for (int n = 0; n < 4; n++) sf_fill(0, sf_line(0, 0, n), 1'b0);
  for (int n = 4; n < 8; n++) sf_fill(0, sf_line(0, 0, n), 1'b1);
  for (int n = 8; n < 12; n++) sf_make_modified(0, sf_line(0, 0, n), random_line());
  $display("[%0d] host 0 holds 12 lines", cycle);

  // Reads at slow media
  media_latency(sf_port(0), 400, 600);
  for (int n = 0; n < 16; n++) begin
    int tag;
    host_issue(1, OP_RD, meta_e'(n % 3), sf_line(1, 0, 16 + n), '0, '0, n % 3 != 0, tag);
    tags.push_back(tag);
  end
  wait_cycles(40);
  fork
    begin
      mb_rc_e rc;
      cfg_release_extent(sf_extent(0), 1, rc);
      tb_check(rc == MB_RC_OK, $sformatf("RELEASE_EXTENT returned %s", rc.name()));
      $display("[%0d] shared extent released with reads in flight", cycle);
      hosts[0].bi_delay_max = 30;
      host_writeback(0, sf_line(0, 0, 8), 1'b0, '1, wb_tag);
    end
  join
  foreach (tags[i]) begin
    sf_wait(1, tags[i], data, poison, "read in flight at the release");
    tb_check(!poison, $sformatf("read %0d in flight at the release was poisoned", i));
  end
  sf_wait(0, wb_tag, data, poison, "writeback after the release");
  tb_check(poison, "writeback sent after the release was not denied");
  media_latency(sf_port(0), 5, 20);
  cfg_wait_extent_free(sf_extent(0));
  sf_check_no_copies(0, 12, "after the sanitize");
  sf_check_no_copies(1, 32, "after the sanitize");
  begin
    mb_rc_e rc;
    cfg_add_extent(sf_extent(0), 1, 4'b0100 & ((MaxHosts'(1) << NUM_HOSTS) - 1), 1'b0, rc);
    tb_check(rc == MB_RC_OK, $sformatf("ADD_EXTENT returned %s", rc.name()));
    for (int n = 0; n < 32; n++) sf_expect_line(2, sf_line(2, 0, n), '0, "new owner");
  end
  hosts_wait_idle();
endtask

// Sanitize over modified copies
task automatic test_sf_sanitize_dirty();
  media_all(5, 30, 10, 1'b1);
  sf_setup(1, 1);
  for (int n = 0; n < 24; n++) begin
    int h = n % 3;
    if (n % 4 == 0) sf_fill(h, sf_line(h, 0, n), 1'b0);
    else if (n % 4 == 1) sf_fill(h, sf_line(h, 0, n), 1'b1);
    else sf_make_modified(h, sf_line(h, 0, n), random_line());
  end
  for (int n = 24; n < 28; n++) begin
    sf_fill(0, sf_line(0, 0, n), 1'b0);
    sf_fill(1, sf_line(1, 0, n), 1'b0);
  end
  $display("[%0d] three hosts hold 28 lines, 12 of them modified", cycle);
  for (int h = 0; h < 3; h++) hosts[h].bireq_cycle.delete();
  sf_release_and_reuse(3 % NUM_HOSTS, 32, 1'b1);
  for (int n = 0; n < 28; n++) begin
    for (int h = 0; h < 3; h++) begin
      if ((n < 24 && h != n % 3) || (n >= 24 && h == 2)) continue;
      if (!hosts[h].bireq_cycle.exists(sf_line(h, 0, n))) begin
        tb_fail($sformatf("host %0d: line %0d was never back-invalidated at its HPA", h, n));
      end
    end
  end
  sf_check_no_copies(0, 28, "after the sanitize");
  sf_check_no_copies(1, 28, "after the sanitize");
  sf_check_no_copies(2, 28, "after the sanitize");
  hosts_wait_idle();
endtask
