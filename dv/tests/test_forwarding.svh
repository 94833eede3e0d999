// Write-to-read forwarding

task automatic test_forwarding();
  int forwarded = 0;

  // Slow write responses
  media_all(1, 20, 0, 1'b1);
  for (int m = 0; m < int'(NUM_MEDIA); m++) medias[m].lat_max = 120;
  setup_default();

  // Reads right behind a write
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int i = 0; i < 24; i++) begin
      hpa_line_t        addr = hosts[h].random_addr();
      logic [DataW-1:0] data = random_line();
      logic [DataW-1:0] got;
      bit               poison;
      bit               ok;
      int               write_tag;
      int               read_tag[3];
      host_write(h, addr, data, write_tag);
      shadow_write(h, addr, data, '1);
      for (int r = 0; r < 1 + i % 3; r++) host_read(h, addr, meta_e'(r), read_tag[r]);
      for (int r = 0; r < 1 + i % 3; r++) begin
        host_wait(h, read_tag[r], got, poison, ok);
        tb_check(!poison && got === data,
                 $sformatf("host %0d: read behind write of HPA 0x%0x wrong", h,
                           longint'(addr) << LineOffsetW));
        if (!hosts[h].done[write_tag]) forwarded++;
      end
      host_wait(h, write_tag, got, poison, ok);
    end
  end
  $display("[%0d] write-read pairs done, %0d reads completed before their write", cycle,
           forwarded);

  // Alternate writes and reads
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int i = 0; i < 16; i++) begin
      hpa_line_t        addr = hosts[h].random_addr();
      logic [DataW-1:0] first = random_line();
      logic [DataW-1:0] second = random_line();
      logic [DataW-1:0] got;
      bit               poison;
      bit               ok;
      int               tags[4];
      host_write(h, addr, first, tags[0]);
      host_read(h, addr, META_NC, tags[1]);
      host_write(h, addr, second, tags[2]);
      host_read(h, addr, META_NC, tags[3]);
      shadow_write(h, addr, second, '1);
      host_wait(h, tags[1], got, poison, ok);
      tb_check(!poison && got === first, $sformatf("host %0d: first read of chain wrong", h));
      host_wait(h, tags[3], got, poison, ok);
      tb_check(!poison && got === second, $sformatf("host %0d: second read of chain wrong", h));
    end
  end
  hosts_wait_idle();
  $display("[%0d] write-read-write-read chains done", cycle);

  // Partial write then read
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int i = 0; i < 12; i++) begin
      hpa_line_t        addr = hosts[h].random_addr();
      logic [DataW-1:0] data = random_line();
      logic [MaskW-1:0] mask = random_mask();
      logic [DataW-1:0] got;
      bit               poison;
      bit               ok;
      int               tags[3];
      logic [DataW-1:0] base = random_line();

      host_write(h, addr, base, tags[0]);
      shadow_write(h, addr, base, '1);
      host_write_partial(h, addr, data, mask, tags[1]);
      shadow_write(h, addr, data, mask);
      host_read(h, addr, META_NC, tags[2]);
      host_wait(h, tags[2], got, poison, ok);
      tb_check(!poison && got === shadow_get(h, addr),
               $sformatf("host %0d: read behind partial write of HPA 0x%0x wrong", h,
                         longint'(addr) << LineOffsetW));
    end
  end
  hosts_wait_idle();
  $display("[%0d] partial write-read pairs done", cycle);

  // Mixed stream on few lines
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hosts[h].region_lines[0] = 6;
    hosts[h].max_in_flight = 64;
    host_mix(h, 3, 2, 1);
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 1500);
    join_none
  end
  wait fork;
  hosts_wait_idle();
  $display("[%0d] same-line streams done", cycle);
endtask
