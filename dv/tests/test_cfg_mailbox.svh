// Mailbox commands

  // Check GET_EXTENT fields
  task automatic cfgt_expect_extent(input int unsigned index, input extent_state_e state,
                                    input logic [MaxHosts-1:0] mask, input bit shared,
                                    input string what);
    extent_state_e       seen_state;
    logic [MaxHosts-1:0] seen_mask;
    bit                  seen_shared;
    cfgt_extent_state(index, seen_state, seen_mask, seen_shared);
    tb_check(seen_state == state && seen_mask == mask && seen_shared == shared,
             $sformatf("%s: extent %0d is %s mask 0x%02h shared %0d, expected %s 0x%02h %0d",
                       what, index, seen_state.name(), seen_mask, seen_shared, state.name(),
                       mask, shared));
  endtask

  task automatic test_cfg_mailbox();
    int unsigned         total = NUM_MEDIA * MEDIA_EXTENTS;
    int unsigned         a = 3;
    int unsigned         b = 7;
    int unsigned         wide = (NUM_MEDIA - 1) * MEDIA_EXTENTS;
    logic [MaxHosts-1:0] all_hosts = MaxHosts'((1 << NUM_HOSTS) - 1);
    logic [31:0]         value;
    bit                  slverr;
    int unsigned         seen;
    extent_state_e       state;
    logic [MaxHosts-1:0] mask;
    bit                  shared;

    // Ring before the walk ends
    if (FEATURE_DC) begin
      reset_dut();
      cfg_write_status(RegMbDoorbell, 32'h1, slverr);
      cfg_read(RegMbStatus, value);
      tb_check(slverr, "doorbell before READY: no PSLVERR");
      tb_check(!value[MbStatusBusy] && !value[MbStatusReady],
               $sformatf("doorbell before READY: MB_STATUS 0x%08h", value));
    end
    bring_up();

    // Run the common commands
    cfgt_mailbox_expect(MB_NOP, 32'hFFFF_FFFF, '0, '0, '0, MB_RC_OK, "NOP");
    cfgt_mailbox_expect(mb_command_e'(8'h04), '0, 32'h1, 32'h1, '0, MB_RC_BAD_COMMAND,
                        "command 0x04");
    cfgt_mailbox_expect(mb_command_e'(8'hFF), '0, '0, '0, '0, MB_RC_BAD_COMMAND,
                        "command 0xFF");
    cfgt_expect_reg(RegMbResult, '0, '1, "MB_RESULT before any GET_EXTENT");

    // Refuse extent commands
    if (!FEATURE_DC) begin
      cfgt_mailbox_expect(MB_ADD_EXTENT, 0, 1, 1, 0, MB_RC_UNSUPPORTED, "ADD without extents");
      cfgt_mailbox_expect(MB_ADD_EXTENT, 0, 0, 0, 0, MB_RC_UNSUPPORTED,
                          "ADD with bad arguments without extents");
      cfgt_mailbox_expect(MB_RELEASE_EXTENT, 0, 1, 0, 0, MB_RC_UNSUPPORTED,
                          "RELEASE without extents");
      cfgt_mailbox_expect(MB_GET_EXTENT, 0, 0, 0, 0, MB_RC_UNSUPPORTED, "GET without extents");
      cfgt_mailbox_expect(MB_GET_EXTENT, total, 0, 0, 0, MB_RC_UNSUPPORTED,
                          "GET past the table without extents");
      cfgt_expect_reg(RegMbResult, '0, '1, "MB_RESULT after refused commands");
      $display("[%0d] cfg_mailbox done", cycle);
      return;
    end

    // Check the zeroed state
    cfgt_expect_extent(0, EXT_FREE, '0, 1'b0, "after reset zeroing");
    cfgt_expect_extent(total - 1, EXT_FREE, '0, 1'b0, "after reset zeroing");

    // Refuse bad arguments first
    cfgt_mailbox_expect(MB_ADD_EXTENT, a, 0, 1, 0, MB_RC_BAD_ARGUMENT, "ADD count 0");
    cfgt_mailbox_expect(MB_RELEASE_EXTENT, a, 0, 0, 0, MB_RC_BAD_ARGUMENT, "RELEASE count 0");
    cfgt_mailbox_expect(MB_ADD_EXTENT, a, 1, 0, 0, MB_RC_BAD_ARGUMENT, "ADD mask 0");
    cfgt_mailbox_expect(MB_ADD_EXTENT, total, 0, 1, 0, MB_RC_BAD_ARGUMENT,
                        "ADD count 0 past the table");
    if (NUM_HOSTS < MaxHosts) begin
      cfgt_mailbox_expect(MB_ADD_EXTENT, a, 1, 32'(1) << NUM_HOSTS, 0, MB_RC_BAD_ARGUMENT,
                          "ADD mask beyond NUM_HOSTS");
    end
    if (NUM_HOSTS > 1) begin
      cfgt_mailbox_expect(MB_ADD_EXTENT, a, 1, 3, 0, MB_RC_BAD_ARGUMENT,
                          "ADD two hosts not shared");
    end
    cfgt_mailbox_expect(MB_ADD_EXTENT, a, 1, 32'hFFFF_FF01, 32'hFFFF_FFFE, MB_RC_OK,
                        "ADD with ignored argument bits");
    cfgt_expect_extent(a, EXT_ALLOCATED, 1, 1'b0, "ADD with ignored argument bits");
    cfgt_release(a, 1);
    cfgt_wait_free_ordered(a, seen);

    // Refuse bad indexes next
    cfgt_mailbox_expect(MB_ADD_EXTENT, total, 1, 1, 0, MB_RC_BAD_INDEX, "ADD first past");
    cfgt_mailbox_expect(MB_ADD_EXTENT, total - 1, 2, 1, 0, MB_RC_BAD_INDEX, "ADD last past");
    cfgt_mailbox_expect(MB_ADD_EXTENT, 32'hFFFF_FFFF, 2, 1, 0, MB_RC_BAD_INDEX,
                        "ADD range wrapping 32 bits");
    cfgt_mailbox_expect(MB_ADD_EXTENT, 1, 32'hFFFF_FFFF, 1, 0, MB_RC_BAD_INDEX,
                        "ADD count wrapping 32 bits");
    cfgt_mailbox_expect(MB_RELEASE_EXTENT, total, 1, 0, 0, MB_RC_BAD_INDEX,
                        "RELEASE first past");
    cfgt_mailbox_expect(MB_RELEASE_EXTENT, total - 1, 2, 0, 0, MB_RC_BAD_INDEX,
                        "RELEASE of a FREE extent with last past");
    cfgt_mailbox_expect(MB_GET_EXTENT, total, 0, 0, 0, MB_RC_BAD_INDEX, "GET past");

    // Refuse wrong states
    cfgt_mailbox_expect(MB_ADD_EXTENT, a, 2, 1, 0, MB_RC_OK, "ADD two extents");
    cfgt_expect_extent(a, EXT_ALLOCATED, 1, 1'b0, "ADD");
    cfgt_expect_extent(a + 1, EXT_ALLOCATED, 1, 1'b0, "ADD");
    cfgt_mailbox_expect(MB_GET_EXTENT, total, 0, 0, 0, MB_RC_BAD_INDEX, "GET past after GET");
    cfgt_expect_reg(RegMbResult, 32'h0000_0101, '1, "MB_RESULT after a refused GET");
    cfgt_mailbox_expect(MB_ADD_EXTENT, a, 2, 1, 0, MB_RC_BAD_STATE, "ADD of ALLOCATED");
    cfgt_mailbox_expect(MB_ADD_EXTENT, a + 1, 2, 1, 0, MB_RC_BAD_STATE,
                        "ADD of ALLOCATED and FREE");
    cfgt_expect_extent(a + 2, EXT_FREE, '0, 1'b0, "refused ADD");
    cfgt_mailbox_expect(MB_RELEASE_EXTENT, a + 2, 1, 0, 0, MB_RC_BAD_STATE, "RELEASE of FREE");
    cfgt_mailbox_expect(MB_RELEASE_EXTENT, a, 3, 0, 0, MB_RC_BAD_STATE,
                        "RELEASE of ALLOCATED and FREE");
    cfgt_expect_extent(a, EXT_ALLOCATED, 1, 1'b0, "refused RELEASE");

    // Add shared extents
    if (NUM_HOSTS > 1) begin
      cfgt_mailbox_expect(MB_ADD_EXTENT, b, 1, all_hosts, 1, MB_RC_OK, "ADD shared");
      cfgt_expect_extent(b, EXT_ALLOCATED, all_hosts, 1'b1, "ADD shared");
    end
    cfgt_mailbox_expect(MB_ADD_EXTENT, b + 1, 1, 1, 1, MB_RC_OK, "ADD shared to one host");
    cfgt_expect_extent(b + 1, EXT_ALLOCATED, 1, 1'b1, "ADD shared to one host");

    // Copy the arguments
    cfg_write(RegMbCommand, 32'(MB_GET_EXTENT));
    cfg_write(RegMbArg0, a);
    cfg_write(RegMbDoorbell, 32'h1);
    cfg_write(RegMbArg0, a + 2);
    do begin
      cfg_read(RegMbStatus, value);
    end while (value[MbStatusBusy]);
    cfgt_expect_reg(RegMbResult, 32'h0000_0101, '1, "GET with ARG0 rewritten after the doorbell");

    // Release to FREE
    cfgt_mailbox_expect(MB_RELEASE_EXTENT, a, 2, 0, 0, MB_RC_OK, "RELEASE two extents");
    cfgt_wait_free_ordered(a, seen);
    cfgt_wait_free_ordered(a + 1, seen);
    cfgt_mailbox_expect(MB_RELEASE_EXTENT, b + 1, 1, 0, 0, MB_RC_OK, "RELEASE shared");
    cfgt_extent_state(b + 1, state, mask, shared);
    tb_check(shared || state == EXT_FREE, "shared bit cleared before FREE");
    cfgt_wait_free_ordered(b + 1, seen);
    cfgt_expect_extent(b + 1, EXT_FREE, '0, 1'b0, "shared extent after FREE");

    // Ring during a long ADD
    $display("[%0d] doorbell while busy", cycle);
    cfg_write(RegIrqStatus, 32'h1);
    cfg_write(RegIrqEnable, 32'h1);
    cfg_write(RegMbCommand, 32'(MB_ADD_EXTENT));
    cfg_write(RegMbArg0, wide);
    cfg_write(RegMbArg1, MEDIA_EXTENTS);
    cfg_write(RegMbArg2, 1);
    cfg_write(RegMbArg3, 0);
    cfg_write(RegMbDoorbell, 32'h1);
    cfg_write(RegMbCommand, 32'(MB_NOP));
    cfg_write_status(RegMbDoorbell, 32'h1, slverr);
    tb_check(slverr, "doorbell during an ADD of a whole port: no PSLVERR");
    do begin
      cfg_read(RegMbStatus, value);
    end while (value[MbStatusBusy]);
    tb_check(value[15:8] == MB_RC_OK, $sformatf("ADD of a whole port returned 0x%02h",
                                                value[15:8]));
    cfgt_expect_extent(wide + MEDIA_EXTENTS - 1, EXT_ALLOCATED, 1, 1'b0, "ADD of a whole port");
    wait_cycles(2);
    tb_check(irq == 1'b1, "irq low after a command with MB_DONE enabled");
    cfg_write(RegIrqStatus, 32'h1);
    wait_cycles(2);
    tb_check(irq == 1'b0, "irq high after MB_DONE was cleared");
    cfg_write(RegIrqEnable, 32'h0);
    $display("[%0d] cfg_mailbox done", cycle);
  endtask
