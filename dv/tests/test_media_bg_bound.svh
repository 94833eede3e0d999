// Background bound at one port

task automatic test_media_bg_bound();
  int unsigned     period = 51;
  int              reads = 24;
  int              in_flight = 2;
  int              port = (NUM_MEDIA > 1) ? 1 : 0;
  int              reader = int'(NUM_HOSTS) - 1;
  int              zeroer = (NUM_HOSTS > 1) ? 0 : reader;
  int unsigned     zero_extent = 2;
  longint unsigned lines;
  int              tags[$];
  int              sent = 0;
  mb_rc_e          rc;

  if (!FEATURE_SCRUB || !FEATURE_DC || NUM_HOSTS < 2 || MEDIA_EXTENTS < 16) begin
    tb_fail("the background bound test needs the scrub, extents, two hosts and 16 extents per port");
    return;
  end
  u_watchdog.set_limit(200000);
  media_all(40, 40, 0, 1'b1);
  bring_up();

  // Reader and lent extent
  qr_region_on_port(reader, 0, port, MEDIA_EXTENTS - 2, 2);
  qr_region_on_port(zeroer, 0, port, zero_extent, 1, 64'h8_0000_0000);
  lines = (2 * EXTENT_BYTES) >> LineOffsetW;
  bg_port = port;
  bg_host = reader;
  bg_zero_first = longint'(zero_extent) << (EXTENT_SHIFT - LineOffsetW);
  bg_zero_lines = EXTENT_BYTES >> LineOffsetW;

  // Slow port, scrub, release
  medias[port].ready_period = period;
  qr_scrub_start(2);
  cfg_release_extent(port * MEDIA_EXTENTS + zero_extent, 1, rc);
  tb_check(rc == MB_RC_OK, $sformatf("RELEASE_EXTENT returned %s", rc.name()));
  wait_cycles(3000);
  $display("[%0d] port %0d ready in 1 of %0d cycles: %0d scrub reads and %0d zero writes so far",
           cycle, port, period, bg_scrub_count, bg_zero_count);

  // Host reads on idle lines
  while ((sent < reads || tags.size() != 0) && bg_late == 0) begin
    for (int i = tags.size() - 1; i >= 0; i--) begin
      if (hosts[reader].done[tags[i]]) tags.delete(i);
    end
    if (sent < reads && tags.size() < in_flight) begin
      hpa_line_t addr;
      int        tag;
      do addr = hpa_line_t'((64'h4_0000_0000 >> LineOffsetW) + ({$urandom, $urandom} % lines));
      while (hosts[reader].line_out.exists(addr));
      host_read(reader, addr, META_NC, tag);
      tags.push_back(tag);
      sent++;
    end
    @(posedge clk);
  end
  $display("[%0d] %0d of %0d host reads granted; at most %0d scrub reads, %0d zero writes and %0d host reads passed one, longest wait %0d cycles",
           cycle, bg_granted, sent, bg_max_scrub, bg_max_zero, bg_max_read, bg_max_wait);
  $display("[%0d] %0d scrub reads and %0d zero writes at port %0d in all", cycle, bg_scrub_count,
           bg_zero_count, port);
  tb_check(bg_zero_count != 0, "no zero write reached the slowed port");

  // Full rate and drain
  medias[port].ready_period = 0;
  qr_scrub_stop();
  hosts_wait_idle(100000);
  bg_port = -1;
endtask
