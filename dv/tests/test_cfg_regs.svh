// Register values and access types

  task automatic test_cfg_regs();
    logic [31:0] rdata;
    bit          slverr;
    bit          ok;
    logic [15:0] ro_regs[$];
    logic [15:0] holes[$];
    logic [31:0] patterns[3];

    // Global reset values
    cfg_wait_ready();
    $display("[%0d] checking global reset values", cycle);
    cfgt_expect_reg(RegId, 32'h4C50_4D43, '1, "ID");
    cfgt_expect_reg(RegId | 16'h3, 32'h4C50_4D43, '1, "ID, low address bits ignored");
    cfgt_expect_reg(RegVersion, 32'h0001_0000, '1, "VERSION");
    cfgt_expect_reg(RegBuildSize, {8'(EXTENT_SHIFT), 8'(NUM_DECODERS), 8'(NUM_MEDIA),
                                   8'(NUM_HOSTS)}, '1, "BUILD_SIZE");
    cfgt_expect_reg(RegBuildTable, {16'(TRACKER_ENTRIES), 16'(MEDIA_EXTENTS)}, '1,
                    "BUILD_TABLE");
    cfgt_expect_reg(RegBuildFeatures, {20'h0, 4'(MEDIA_ID_WIDTH), 4'h0, FEATURE_QOS_REG,
                                       FEATURE_SCRUB, FEATURE_DC, FEATURE_SF}, '1,
                    "BUILD_FEATURES");
    cfgt_expect_reg(RegBuildSf, 32'(SF_ENTRIES), '1, "BUILD_SF");
    cfgt_expect_reg(RegScratch, '0, '1, "SCRATCH");
    cfgt_expect_reg(RegStatus, 32'h1, 32'hFFFF_FFFD, "STATUS");
    cfgt_expect_reg(RegIrqStatus, '0, 32'hFFFF_FFFD, "IRQ_STATUS");
    cfgt_expect_reg(RegIrqEnable, '0, '1, "IRQ_ENABLE");
    tb_check(irq == 1'b0, "irq high after reset");
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      cfgt_expect_reg(RegWeightBase + 16'(4 * h), 32'h1, '1, $sformatf("WEIGHT[%0d]", h));
    end
    cfgt_expect_reg(RegMbCommand, '0, '1, "MB_COMMAND");
    cfgt_expect_reg(RegMbArg0, '0, '1, "MB_ARG0");
    cfgt_expect_reg(RegMbArg1, '0, '1, "MB_ARG1");
    cfgt_expect_reg(RegMbArg2, '0, '1, "MB_ARG2");
    cfgt_expect_reg(RegMbArg3, '0, '1, "MB_ARG3");
    cfgt_expect_reg(RegMbDoorbell, '0, '1, "MB_DOORBELL");
    cfgt_expect_reg(RegMbStatus, 32'h2, '1, "MB_STATUS");
    cfgt_expect_reg(RegMbResult, '0, '1, "MB_RESULT");
    cfgt_expect_reg(RegErrLevel, '0, '1, "ERR_LEVEL");
    cfgt_expect_reg(RegErrPop, '0, '1, "ERR_POP");
    cfgt_expect_reg(RegErrRecord0, '0, '1, "ERR_RECORD0");
    cfgt_expect_reg(RegErrRecord1, '0, '1, "ERR_RECORD1");
    cfgt_expect_reg(RegErrRecord2, '0, '1, "ERR_RECORD2");
    cfgt_expect_reg(RegErrDrops, '0, '1, "ERR_DROPS");
    for (int m = 0; m < int'(NUM_MEDIA); m++) begin
      cfgt_expect_reg(RegCorrectedBase + 16'(4 * m), '0, '1, $sformatf("CORRECTED[%0d]", m));
    end

    // Decoder reset values
    $display("[%0d] checking decoder reset values", cycle);
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      for (int d = 0; d < int'(NUM_DECODERS); d++) begin
        for (int offset = 0; offset < 'h30; offset += 4) begin
          cfgt_expect_reg(dec_reg(h, d, 16'(offset)), '0, '1,
                          $sformatf("host %0d decoder %0d offset 0x%02h", h, d, offset));
        end
      end
    end

    // Write read-only registers
    $display("[%0d] checking read-only registers", cycle);
    ro_regs = '{RegId, RegVersion, RegBuildSize, RegBuildTable, RegBuildFeatures, RegBuildSf,
                RegStatus, RegMbStatus, RegMbResult, RegErrLevel, RegErrRecord0,
                RegErrRecord1, RegErrRecord2, RegErrDrops};
    for (int m = 0; m < int'(NUM_MEDIA); m++) ro_regs.push_back(RegCorrectedBase + 16'(4 * m));
    foreach (ro_regs[i]) begin
      logic [31:0] value_old;
      logic [31:0] value_new;
      cfg_read(ro_regs[i], value_old);
      cfg_write_status(ro_regs[i], 32'hFFFF_FFFF, slverr);
      tb_check(!slverr, $sformatf("write to read-only 0x%04h got PSLVERR", ro_regs[i]));
      cfg_read(ro_regs[i], value_new);
      tb_check((value_old & 32'hFFFF_FFFD) == (value_new & 32'hFFFF_FFFD),
               $sformatf("read-only 0x%04h changed from 0x%08h to 0x%08h", ro_regs[i], value_old,
                         value_new));
    end
    cfg_write(dec_reg(0, 0, DecStatus), 32'hFFFF_FFFF);
    cfgt_expect_reg(dec_reg(0, 0, DecStatus), '0, '1, "DEC_STATUS after a write");

    // Check writable bits
    $display("[%0d] checking read-write registers", cycle);
    patterns = '{32'hA5A5_5A5A, 32'hFFFF_FFFF, 32'h0000_0000};
    foreach (patterns[i]) begin
      cfg_write(RegScratch, patterns[i]);
      cfgt_expect_reg(RegScratch, patterns[i], '1, "SCRATCH");
    end
    cfg_write(RegIrqEnable, 32'hFFFF_FFFF);
    cfgt_expect_reg(RegIrqEnable, 32'h3F, '1, "IRQ_ENABLE");
    cfg_write(RegIrqEnable, 32'h0);
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      cfg_write(RegWeightBase + 16'(4 * h), 32'hFFFF_FFF0 | 32'(h + 3));
      cfgt_expect_reg(RegWeightBase + 16'(4 * h), 32'(h + 3), '1, "WEIGHT");
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) cfg_write(RegWeightBase + 16'(4 * h), 32'h1);
    cfg_write(RegMbCommand, 32'hFFFF_FFFF);
    cfgt_expect_reg(RegMbCommand, 32'hFF, '1, "MB_COMMAND");
    cfg_write(RegMbArg0, 32'hFFFF_FFFF);
    cfgt_expect_reg(RegMbArg0, 32'hFFFF_FFFF, '1, "MB_ARG0");
    cfg_write(RegMbArg1, 32'hFFFF_FFFF);
    cfgt_expect_reg(RegMbArg1, 32'hFFFF_FFFF, '1, "MB_ARG1");
    cfg_write(RegMbArg2, 32'hFFFF_FFFF);
    cfgt_expect_reg(RegMbArg2, 32'hFF, '1, "MB_ARG2");
    cfg_write(RegMbArg3, 32'hFFFF_FFFF);
    cfgt_expect_reg(RegMbArg3, 32'h1, '1, "MB_ARG3");
    cfg_write(RegMbCommand, '0);
    cfg_write(RegMbArg0, '0);
    cfg_write(RegMbArg1, '0);
    cfg_write(RegMbArg2, '0);
    cfg_write(RegMbArg3, '0);

    // Write decoder fields
    begin
      int          h = int'(NUM_HOSTS) - 1;
      int          d = int'(NUM_DECODERS) - 1;
      logic [31:0] masks[10] = '{32'hFFFF_FFFF, 32'h000F_FFFF, 32'hFFFF_FFFF, 32'h000F_FFFF,
                                 32'hFFFF_FFFF, 32'h0000_003F, 32'h0000_000F, 32'h0000_0007,
                                 32'hFFFF_FFFF, 32'hFFFF_FFFF};
      for (int word = 0; word < 10; word++) begin
        cfg_write(dec_reg(h, d, 16'(4 * word)), 32'hFFFF_FFFF);
        cfgt_expect_reg(dec_reg(h, d, 16'(4 * word)), masks[word], '1,
                        $sformatf("decoder field %0d", word));
        cfg_write(dec_reg(h, d, 16'(4 * word)), '0);
      end
    end

    // Write-only registers read zero
    $display("[%0d] checking write-only and write-one-to-clear registers", cycle);
    cfg_write(RegErrPop, 32'h1);
    cfgt_expect_reg(RegErrPop, '0, '1, "ERR_POP");
    cfgt_expect_reg(RegErrLevel, '0, '1, "ERR_LEVEL after a pop of an empty FIFO");
    cfg_write(RegMbDoorbell, 32'h0);
    cfgt_expect_reg(RegMbDoorbell, '0, '1, "MB_DOORBELL");
    cfgt_expect_reg(RegMbStatus, 32'h2, '1, "MB_STATUS after a doorbell write of 0");

    // Clear IRQ_STATUS
    if (FEATURE_DC) begin
      cfg_wait_sanitize_idle();
      cfgt_expect_reg(RegIrqStatus, 32'h2, '1, "IRQ_STATUS after the reset zeroing");
      cfg_write(RegIrqEnable, 32'h2);
      wait_cycles(2);
      tb_check(irq == 1'b1, "irq low with SANITIZE_DONE set and enabled");
      cfg_write(RegIrqStatus, 32'h1);
      cfgt_expect_reg(RegIrqStatus, 32'h2, '1, "IRQ_STATUS after clearing another bit");
      cfg_write(RegIrqStatus, 32'h2);
      cfgt_expect_reg(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after clearing SANITIZE_DONE");
      wait_cycles(2);
      tb_check(irq == 1'b0, "irq high after IRQ_STATUS was cleared");
      cfg_write(RegIrqEnable, 32'h0);
    end
    cfgt_mailbox_expect(MB_NOP, '0, '0, '0, '0, MB_RC_OK, "NOP");
    cfgt_expect_reg(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.MB_DONE after a command");
    cfg_write(RegIrqStatus, 32'h1);
    cfgt_expect_reg(RegIrqStatus, 32'h0, 32'h1, "IRQ_STATUS.MB_DONE after its clear");

    // Write single byte lanes
    $display("[%0d] checking byte strobes", cycle);
    cfg_write(RegScratch, 32'h1122_3344);
    model.expect_strobe(4'b0101);
    u_apb.transfer(1'b1, RegScratch, 32'hAABB_CCDD, 4'b0101, rdata, slverr, ok);
    tb_check(ok && !slverr, "SCRATCH write with strobes 0101 failed");
    cfgt_expect_reg(RegScratch, 32'h11BB_33DD, '1, "SCRATCH after strobes 0101");
    model.expect_strobe(4'b0000);
    u_apb.transfer(1'b1, RegScratch, 32'h0, 4'b0000, rdata, slverr, ok);
    cfgt_expect_reg(RegScratch, 32'h11BB_33DD, '1, "SCRATCH after strobes 0000");
    model.expect_strobe(4'b1110);
    u_apb.transfer(1'b1, RegMbDoorbell, 32'h1, 4'b1110, rdata, slverr, ok);
    wait_cycles(4);
    cfgt_expect_reg(RegMbStatus, 32'h0000_0002, 32'h0000_0003,
                    "MB_STATUS after a doorbell without the strobe of bit 0");

    // Access every hole
    $display("[%0d] checking unmapped addresses", cycle);
    holes = '{16'h0028, 16'h002C, 16'h00FC, 16'h01FC, 16'h0220, 16'h02FC, 16'h0318, 16'h037C,
              16'h04FC, 16'h0FFC, dec_reg(0, 0, 16'h30), dec_reg(0, 0, 16'h3C), 16'h2000,
              16'h8000, 16'hFFFC};
    if (NUM_HOSTS < MaxHosts) begin
      holes.push_back(RegWeightBase + 16'(4 * NUM_HOSTS));
      holes.push_back(dec_reg(int'(NUM_HOSTS), 0, 16'h0));
    end
    if (NUM_MEDIA < MaxMedia) holes.push_back(RegCorrectedBase + 16'(4 * NUM_MEDIA));
    if (NUM_DECODERS < MaxDecoders) holes.push_back(dec_reg(0, int'(NUM_DECODERS), 16'h0));
    foreach (holes[i]) cfgt_expect_unmapped(holes[i]);
    cfgt_expect_reg(RegScratch, 32'h11BB_33DD, '1, "SCRATCH after writes to holes");

    // Reset restores the values
    $display("[%0d] checking reset of written registers", cycle);
    cfg_write(RegIrqEnable, 32'h5);
    cfg_write(RegWeightBase, 32'h9);
    reset_dut();
    cfg_wait_ready();
    cfgt_expect_reg(RegScratch, '0, '1, "SCRATCH after reset");
    cfgt_expect_reg(RegIrqEnable, '0, '1, "IRQ_ENABLE after reset");
    cfgt_expect_reg(RegWeightBase, 32'h1, '1, "WEIGHT[0] after reset");
    cfgt_expect_reg(RegIrqStatus, '0, 32'hFFFF_FFFD, "IRQ_STATUS after reset");
    $display("[%0d] cfg_regs done", cycle);
  endtask
