// Private reads

task automatic test_private_read();
  logic [DataW-1:0] data;
  bit               poison;
  int               tags[$];

  media_all(1, 60, 0, 1'b1);
  setup_default();

  // Blocking reads, every meta
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int i = 0; i < 12; i++) begin
      hpa_line_t addr = hosts[h].random_addr();
      host_read_wait(h, addr, meta_e'(i % 3), data, poison);
      tb_check(!poison, $sformatf("host %0d: read of 0x%0x poisoned", h, addr << 6));
    end
  end
  $display("[%0d] blocking reads done", cycle);

  // Write, then read back
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int i = 0; i < 16; i++) begin
      hpa_line_t addr = hosts[h].random_addr();
      host_write_wait(h, addr, random_line(), poison);
    end
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      begin
        for (int i = 0; i < 200; i++) begin
          int tag;
          host_read(hh, hosts[hh].random_addr(), meta_e'($urandom_range(0, 2)), tag);
        end
      end
    join_none
  end
  wait fork;
  hosts_wait_idle();
  $display("[%0d] non-blocking reads done", cycle);

  // Read streams
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hosts[h].max_in_flight = 256;
    host_mix(h, 1, 0, 0);
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 2000);
    join_none
  end
  wait fork;
  hosts_wait_idle();
  $display("[%0d] read streams done", cycle);
endtask
