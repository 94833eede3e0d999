// Duplicate tags

task automatic test_dup_tag();
  int unsigned dups = 0;
  err_rec_t    recs[$];
  logic [31:0] drops;
  int unsigned dup_records = 0;

  media_all(1, 10, 0, 1'b1);
  setup_default();

  for (int round = 0; round < 6; round++) begin
    int               h = round % NUM_HOSTS;
    hpa_line_t        addr = hosts[h].random_addr();
    hpa_line_t        other = hosts[h].random_addr();
    int               port;
    longint unsigned  local_addr;
    int               tag;
    host_req_t        dup;
    logic [DataW-1:0] data;
    logic [DataW-1:0] written = random_line();
    bit               poison;
    bit               ok;
    bit               first_is_write = (round % 2) == 1;

    // Hold the first request
    void'(decode_hpa(h, longint'(addr) << LineOffsetW, port, local_addr));
    medias[port].freeze_ar = 1'b1;
    medias[port].freeze_aw = 1'b1;
    if (first_is_write) begin
      host_write(h, addr, written, tag);
      shadow_write(h, addr, written, '1);
    end else begin
      host_read(h, addr, META_NC, tag);
    end
    wait_cycles(30);
    tb_check(!hosts[h].done[tag], "first request answered while media was held");

    // Send a duplicate tag
    dup.opcode = opcode_e'($urandom_range(0, 2));
    dup.meta = META_NC;
    dup.addr = other;
    dup.tag = TagW'(tag);
    dup.mask = random_mask();
    dup.data = random_line();
    host_send_raw(h, dup);
    dups++;
    wait_cycles(60);
    tb_check(!hosts[h].done[tag], $sformatf("host %0d: tag 0x%03x answered before media ran", h,
                                            tag));

    // Expect one response
    medias[port].freeze_ar = 1'b0;
    medias[port].freeze_aw = 1'b0;
    host_wait(h, tag, data, poison, ok);
    tb_check(ok && !poison, $sformatf("host %0d: first request of tag 0x%03x failed", h, tag));
    if (!first_is_write) begin
      tb_check(data === shadow_get(h, addr), $sformatf("host %0d: read of tag 0x%03x wrong", h,
                                                      tag));
    end
    wait_cycles(100);
    check_read(h, other);
    $display("[%0d] duplicate of tag 0x%03x on host %0d dropped", cycle, tag, h);
  end

  // One record per duplicate
  cfg_drain_errors(recs);
  cfg_read(RegErrDrops, drops);
  foreach (recs[i]) begin
    if (recs[i].kind == ERR_TAG_DUPLICATE) dup_records++;
    else tb_fail($sformatf("unexpected error record of type %s", recs[i].kind.name()));
  end
  tb_check(dup_records == dups && drops == 0,
           $sformatf("%0d ERR_TAG_DUPLICATE records and %0d drops for %0d duplicates",
                     dup_records, drops, dups));
endtask
