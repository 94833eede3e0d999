// Same-line request race

task automatic test_same_line_race();
  opcode_e pattern[6][2] = '{'{OP_RD, OP_WR}, '{OP_WR, OP_WR}, '{OP_WR, OP_RD},
                             '{OP_RD, OP_RD}, '{OP_WRP, OP_RD}, '{OP_WR, OP_WRP}};
  int unsigned pairs = 0;

  setup_default();
  for (int lat = 1; lat <= 4; lat++) begin
    media_all(lat, lat, 0, 1'b0);
    for (int gap = 0; gap <= 5; gap++) begin
      for (int p = 0; p < 6; p++) begin
        int               h = $urandom_range(0, NUM_HOSTS - 1);
        hpa_line_t        addr = hosts[h].random_addr();
        logic [DataW-1:0] old_data = shadow_get(h, addr);
        logic [DataW-1:0] data[2];
        logic [MaskW-1:0] mask[2];
        logic [DataW-1:0] got;
        bit               poison;
        bit               ok;
        int               tags[2];

        // Issue the pair
        for (int i = 0; i < 2; i++) begin
          data[i] = random_line();
          mask[i] = (pattern[p][i] == OP_WRP) ? random_mask() : '1;
          if (i == 1) wait_cycles(gap);
          host_issue(h, pattern[p][i], META_NC, addr, data[i], mask[i], 1'b0, tags[i]);
          if (pattern[p][i] != OP_RD) shadow_write(h, addr, data[i], mask[i]);
          else if (i == 0) old_data = shadow_get(h, addr);
        end

        // Reads see earlier writes
        for (int i = 0; i < 2; i++) begin
          host_wait(h, tags[i], got, poison, ok);
          tb_check(ok && !poison, $sformatf("pair %0d: request %0d failed", pairs, i));
          if (pattern[p][i] == OP_RD) begin
            tb_check(got === ((i == 0) ? old_data : shadow_get(h, addr)),
                     $sformatf("pair %0d (%s then %s, gap %0d, latency %0d): read %0d wrong",
                               pairs, pattern[p][0].name(), pattern[p][1].name(), gap, lat, i));
          end
        end
        check_read(h, addr);
        pairs++;
      end
    end
    $display("[%0d] latency %0d: pairs at gaps 0 to 5 done", cycle, lat);
  end

  // Four lines per host
  media_all(1, 3, 0, 1'b1);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hosts[h].region_lines[0] = 4;
    hosts[h].max_in_flight = 64;
    host_mix(h, 2, 2, 1);
  end
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    fork
      automatic int hh = h;
      host_stream(hh, 1500);
    join_none
  end
  wait fork;
  hosts_wait_idle();
  $display("[%0d] %0d pairs and the hammer done", cycle, pairs);
endtask
