// Media poison and errors

task automatic test_media_poison();
  int unsigned      expect_poison = 0;
  int unsigned      expect_write = 0;
  int unsigned      seen_poison = 0;
  int unsigned      seen_write = 0;
  err_rec_t         recs[$];
  logic [31:0]      drops;
  logic [DataW-1:0] data;
  bit               poison;
  bit               ok;
  int               tag;

  media_all(1, 30, 0, 1'b1);
  setup_default();

  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    for (int k = 0; k < 3; k++) begin
      int unsigned     pos = $urandom_range(0, dec_info[h][0].ways - 1);
      int              port = int'(dec_info[h][0].targets[pos]);
      longint unsigned index = $urandom_range(0, 255);
      longint          mline = longint'((dec_info[h][0].dpa_base >> LineOffsetW) + index);
      hpa_line_t       addr = line_at(h, 0, pos, index);
      media_err_e      kind = media_err_e'(1 + k);
      logic [DataW-1:0] fill = random_line();
      logic [MaskW-1:0] mask = random_mask() & ~64'h1;

      // Poisoned reads
      shadow_full_write(h, addr, fill);
      media_poison(port, mline, kind);
      host_read_wait(h, addr, META_NC, data, poison);
      tb_check(poison, $sformatf("host %0d: read of %s line not poisoned", h, kind.name()));
      expect_poison++;

      // Partial write keeps poison
      shadow_partial_write(h, addr, random_line(), mask);
      host_read_wait(h, addr, META_NC, data, poison);
      tb_check(poison, $sformatf("host %0d: poison gone after a partial write", h));
      expect_poison++;

      // A full write clears it
      media_poison(port, mline, MEDIA_OK);
      shadow_full_write(h, addr, random_line());
      check_read(h, addr);

      // Write errors
      media_write_error(port, mline, 1'b1);
      host_write(h, addr, random_line(), tag);
      host_wait(h, tag, data, poison, ok);
      tb_check(ok && poison, $sformatf("host %0d: write with SLVERR not poisoned", h));
      expect_write++;
      media_write_error(port, mline, 1'b0);
      shadow_full_write(h, addr, random_line());
      check_read(h, addr);
    end

    // Empty the record FIFO
    wait_cycles(40);
    cfg_drain_errors(recs);
    foreach (recs[i]) begin
      if (recs[i].kind == ERR_MEDIA_POISON) seen_poison++;
      else if (recs[i].kind == ERR_MEDIA_WRITE) seen_write++;
    end
  end
  $display("[%0d] poison and write errors done", cycle);

  // Corrected reads
  for (int m = 0; m < int'(NUM_MEDIA); m++) begin
    logic [31:0] count_before;
    logic [31:0] after;
    int          h = -1;
    int unsigned pos = 0;
    for (int hh = 0; hh < int'(NUM_HOSTS) && h < 0; hh++) begin
      for (int p = 0; p < int'(dec_info[hh][0].ways); p++) begin
        if (dec_info[hh][0].targets[p] == m) begin
          h = hh;
          pos = p;
          break;
        end
      end
    end
    if (h < 0) continue;
    cfg_read(RegCorrectedBase + 16'(4 * m), count_before);
    begin
      hpa_line_t addr = line_at(h, 0, pos, 7);
      longint    mline = longint'((dec_info[h][0].dpa_base >> LineOffsetW) + 7);
      media_corrected(m, mline, 1'b1);
      for (int i = 0; i < 3; i++) check_read(h, addr);
      media_corrected(m, mline, 1'b0);
    end
    cfg_read(RegCorrectedBase + 16'(4 * m), after);
    tb_check(after[15:0] == count_before[15:0] + 3,
             $sformatf("media %0d: CORRECTED went from %0d to %0d after 3 reads", m,
                       count_before[15:0], after[15:0]));
  end
  $display("[%0d] corrected reads done", cycle);

  // One record per error
  cfg_drain_errors(recs);
  cfg_read(RegErrDrops, drops);
  foreach (recs[i]) begin
    if (recs[i].kind == ERR_MEDIA_POISON) seen_poison++;
    else if (recs[i].kind == ERR_MEDIA_WRITE) seen_write++;
  end
  $display("[%0d] %0d poison records, %0d write-error records, %0d drops", cycle, seen_poison,
           seen_write, drops);
  tb_check(seen_poison <= expect_poison && seen_poison + drops >= expect_poison,
           $sformatf("%0d ERR_MEDIA_POISON records for %0d poisoned reads", seen_poison,
                     expect_poison));
  tb_check(seen_write <= expect_write && seen_write + drops >= expect_write,
           $sformatf("%0d ERR_MEDIA_WRITE records for %0d failed writes", seen_write,
                     expect_write));
endtask
