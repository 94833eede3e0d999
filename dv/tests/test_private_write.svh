// Private writes and writebacks

task automatic test_private_write();
  media_all(1, 60, 0, 1'b1);
  setup_default();

  // Write and read back
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int i = 0; i < 16; i++) begin
      hpa_line_t addr = hosts[h].random_addr();
      shadow_full_write(h, addr, random_line());
      check_read(h, addr);
    end
  end
  $display("[%0d] full writes done", cycle);

  // Merge partial writes
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hpa_line_t addr = hosts[h].random_addr();
    shadow_full_write(h, addr, random_line());
    shadow_partial_write(h, addr, random_line(), '0);
    shadow_partial_write(h, addr, random_line(), 64'h1);
    shadow_partial_write(h, addr, random_line(), 64'h8000_0000_0000_0000);
    shadow_partial_write(h, addr, random_line(), 64'hFFFF_FFFF_FFFF_FFFF);
    for (int i = 0; i < 8; i++) shadow_partial_write(h, addr, random_line(), random_mask());
    check_read(h, addr);
  end
  $display("[%0d] partial writes done", cycle);

  // Back-to-back partial writes
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hpa_line_t addr = hosts[h].random_addr();
    for (int i = 0; i < 10; i++) begin
      logic [DataW-1:0] data = random_line();
      logic [MaskW-1:0] mask = random_mask();
      int               tag;
      host_write_partial(h, addr, data, mask, tag);
      shadow_write(h, addr, data, mask);
    end
    check_read(h, addr);
  end
  $display("[%0d] queued partial writes done", cycle);

  // Exclusive lines written back
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int i = 0; i < 6; i++) begin
      hpa_line_t        addr = hosts[h].random_addr();
      logic [DataW-1:0] data;
      logic [DataW-1:0] written;
      logic [MaskW-1:0] mask = random_mask();
      bit               poison;
      bit               ok;
      int               tag;
      host_fill(h, addr, 1'b1, tag);
      host_wait(h, tag, data, poison, ok);
      if (!host_cache_write(h, addr, random_line(), mask)) begin
        tb_fail($sformatf("host %0d: exclusive fill of 0x%0x not cached", h, addr));
        continue;
      end
      written = hosts[h].line_data[addr];
      host_writeback(h, addr, (i % 2) == 1, mask, tag);
      host_wait(h, tag, data, poison, ok);
      tb_check(!poison, $sformatf("host %0d: writeback poisoned", h));
      shadow_write(h, addr, written, (i % 2) == 1 ? mask : '1);
      check_read(h, addr);
    end
  end
  $display("[%0d] writebacks done", cycle);

  // Write and mixed streams
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hosts[h].max_in_flight = 128;
    host_mix(h, 0, 1, 1);
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 1000);
    join_none
  end
  wait fork;
  for (int h = 0; h < int'(NUM_HOSTS); h++) host_mix(h, 2, 1, 1);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 1500);
    join_none
  end
  wait fork;
  hosts_wait_idle();
  $display("[%0d] write streams done", cycle);
endtask
