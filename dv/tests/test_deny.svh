// Denied requests

task automatic test_deny();
  int unsigned     expect_denied = 0;
  int unsigned     expect_miss = 0;
  int unsigned     expect_opcode = 0;
  int unsigned     seen[err_type_e];
  err_rec_t        recs[$];
  logic [31:0]     drops;
  longint unsigned miss_base = 64'h8_0000_0000_0000;

  media_all(1, 30, 0, 1'b1);
  setup_default();

  // Map the denied decoders
  if (FEATURE_DC) begin
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      int              other = (h + 1) % NUM_HOSTS;
      dec_status_e     status;
      longint unsigned size = dec_info[other][0].size;
      longint unsigned spare = longint'(NUM_HOSTS * default_extents()) << EXTENT_SHIFT;
      int unsigned     targets[MaxWays] = dec_info[other][0].targets;
      if (NUM_HOSTS > 1) begin
        cfg_commit_decoder(h, 1, 64'h20_0000_0000, size, dec_info[other][0].dpa_base,
                           ways_code(dec_info[other][0].ways), gran_code(256), targets, 1'b0,
                           status);
        tb_check(status == DEC_ST_OK, $sformatf("host %0d: alias commit returned %s", h,
                                                status.name()));
      end
      if (spare + (longint'(default_extents()) << EXTENT_SHIFT) <=
          (longint'(MEDIA_EXTENTS) << EXTENT_SHIFT)) begin
        cfg_commit_decoder(h, 2, 64'h30_0000_0000, size, spare,
                           ways_code(dec_info[other][0].ways), gran_code(256), targets, 1'b0,
                           status);
        tb_check(status == DEC_ST_OK, $sformatf("host %0d: spare commit returned %s", h,
                                                status.name()));
      end
    end
  end

  // Send denied requests
  for (int round = 0; round < 2; round++) begin
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      for (int kind = 0; kind < 4; kind++) begin
        longint unsigned  base;
        hpa_line_t        addr;
        logic [DataW-1:0] data;
        bit               poison;
        bit               ok;
        int               tag;
        opcode_e          op = opcode_e'($urandom_range(0, 2));
        case (kind)
          0: begin
            if (!FEATURE_DC || NUM_HOSTS < 2) continue;
            base = 64'h20_0000_0000;
          end
          1: begin
            if (!FEATURE_DC || NUM_HOSTS * default_extents() + default_extents() > MEDIA_EXTENTS)
              continue;
            base = 64'h30_0000_0000;
          end
          2: base = miss_base;
          default: begin
            base = 64'h4_0000_0000;
            op = OP_RSV;
          end
        endcase
        addr = hpa_line_t'((base >> LineOffsetW) + $urandom_range(0, 255));
        host_issue(h, op, META_NC, addr, random_line(), random_mask(), 1'b0, tag);
        host_wait(h, tag, data, poison, ok);
        tb_check(ok && poison, $sformatf("host %0d: denied %s (kind %0d) not poisoned", h,
                                         op.name(), kind));
        if (op == OP_RD) begin
          tb_check(data === '0, $sformatf("host %0d: denied read returned nonzero data", h));
        end
        case (kind)
          0, 1: expect_denied++;
          2: expect_miss++;
          default: expect_opcode++;
        endcase
      end
    end
  end
  $display("[%0d] denied requests answered: %0d firewall, %0d decode miss, %0d opcode", cycle,
           expect_denied, expect_miss, expect_opcode);

  // Allowed traffic beside denials
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    hpa_line_t addr = hosts[h].random_addr();
    shadow_full_write(h, addr, random_line());
    check_read(h, addr);
  end

  // Count records by type
  wait_cycles(50);
  cfg_drain_errors(recs);
  cfg_read(RegErrDrops, drops);
  foreach (recs[i]) begin
    if (!seen.exists(recs[i].kind)) seen[recs[i].kind] = 0;
    seen[recs[i].kind]++;
  end
  foreach (seen[k]) $display("[%0d] error records of type %s: %0d", cycle, k.name(), seen[k]);
  $display("[%0d] error records dropped: %0d", cycle, drops);
  tb_check((seen.exists(ERR_DENIED) ? seen[ERR_DENIED] : 0) + drops >= expect_denied &&
           (seen.exists(ERR_DENIED) ? seen[ERR_DENIED] : 0) <= expect_denied,
           "ERR_DENIED record count wrong");
  tb_check((seen.exists(ERR_DECODE_MISS) ? seen[ERR_DECODE_MISS] : 0) + drops >= expect_miss &&
           (seen.exists(ERR_DECODE_MISS) ? seen[ERR_DECODE_MISS] : 0) <= expect_miss,
           "ERR_DECODE_MISS record count wrong");
  tb_check((seen.exists(ERR_BAD_OPCODE) ? seen[ERR_BAD_OPCODE] : 0) + drops >= expect_opcode &&
           (seen.exists(ERR_BAD_OPCODE) ? seen[ERR_BAD_OPCODE] : 0) <= expect_opcode,
           "ERR_BAD_OPCODE record count wrong");
  tb_check(recs.size() + drops == expect_denied + expect_miss + expect_opcode,
           $sformatf("%0d records and %0d drops for %0d denied requests", recs.size(), drops,
                     expect_denied + expect_miss + expect_opcode));
endtask
