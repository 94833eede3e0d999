// Reset during APB transfers

  // Assert rst_n mid-cycle
  /* verilator lint_off ZERODLY */
  task automatic apb_cut_reset(int cycles);
    #($urandom_range(1, 450));
    rst_n = 1'b0;
    reset_count++;
    for (int h = 0; h < MaxHosts; h++) begin
      for (int d = 0; d < MaxDecoders; d++) dec_info[h][d].valid = 1'b0;
      hosts[h].region_base.delete();
      hosts[h].region_lines.delete();
    end
    shadow.delete();
    repeat (cycles) @(posedge clk);
    #($urandom_range(1, 999));
    rst_n = 1'b1;
  endtask
  /* verilator lint_on ZERODLY */

  // PREADY stays low in every cycle in reset and in the two cycles after rst_n rises,
  // because the internal reset is released at the second clock edge
  bit     apb_watch_ready;
  int     apb_watch_after;
  longint apb_ready_violations;

  always @(posedge clk) begin
    if (apb_watch_ready) begin
      if (apb_pready === 1'b1) apb_ready_violations++;
      if (rst_n) begin
        apb_watch_after++;
        if (apb_watch_after >= 2) apb_watch_ready = 1'b0;
      end
    end
  end

  // Meet one transfer with a reset in its setup (phase 0) or access (phase 1) cycle
  // The cycle count read just after rst_n rises is two less than at the third clock
  // edge, the first at which a transfer may complete.
  task automatic apb_reset_case(input bit write, input logic [15:0] addr,
                                input logic [31:0] wdata, input int phase, input bit hold,
                                input bit first_write, input string what);
    bit          cut_ok;
    bit          cut_err;
    logic [31:0] cut_data;
    bit          first_ok;
    bit          first_err;
    logic [31:0] first_data;
    longint      rise_cycle;
    longint      done_cycle;
    logic [31:0] scratch_value = 32'($urandom);

    $display("[%0d] %s: reset in the %s cycle, requester %s", cycle, what,
             phase == 0 ? "setup" : "access", hold ? "holds the transfer" : "abandons it");
    u_apb.gap_max = 0;
    u_apb.hold_in_reset = hold;
    fork
      begin
        u_apb.transfer(write, addr, wdata, 4'hF, cut_data, cut_err, cut_ok);
        done_cycle = cycle;
      end
    join_none

    // Find the chosen cycle
    forever begin
      @(negedge clk);
      if (apb_psel && !apb_penable) break;
    end
    if (phase == 1) begin
      @(negedge clk);
      tb_check(apb_psel && apb_penable, $sformatf("%s: no access cycle after setup", what));
    end
    apb_ready_violations = 0;
    fork
      apb_cut_reset($urandom_range(3, 8));
    join_none
    @(negedge rst_n);
    apb_watch_after = 0;
    apb_watch_ready = 1'b1;
    @(posedge rst_n);
    rise_cycle = cycle;

    if (hold) begin
      // Held transfer after reset
      wait fork;
      tb_check(cut_ok && !cut_err,
               $sformatf("%s: held transfer ok %0d slverr %0d", what, cut_ok, cut_err));
      tb_check(done_cycle - rise_cycle >= 2 && done_cycle - rise_cycle <= 8,
               $sformatf("%s: held transfer completed %0d cycles after rst_n rose, expected the third to the ninth edge",
                         what, done_cycle - rise_cycle));
      if (!write) begin
        tb_check(cut_data == ((addr == RegId) ? 32'h4C50_4D43 : 32'h0),
                 $sformatf("%s: held read returned 0x%08h, not the reset value", what,
                           cut_data));
      end
      $display("[%0d] %s: held transfer completed %0d cycles after rst_n rose", cycle, what,
               done_cycle - rise_cycle);
    end else begin
      // Start the next transfer
      if (first_write) begin
        u_apb.transfer(1'b1, RegScratch, scratch_value, 4'hF, first_data, first_err, first_ok);
      end else begin
        u_apb.transfer(1'b0, RegId, 32'h0, 4'h0, first_data, first_err, first_ok);
      end
      done_cycle = cycle;
      wait fork;
      tb_check(!cut_ok, $sformatf("%s: the abandoned transfer reported completion", what));
      $display("[%0d] %s: first transfer after reset completed %0d cycles after rst_n rose",
               cycle, what, done_cycle - rise_cycle);
      tb_check(first_ok && !first_err,
               $sformatf("%s: first transfer after reset ok %0d slverr %0d", what, first_ok,
                         first_err));
      tb_check(done_cycle - rise_cycle >= 2 && done_cycle - rise_cycle <= 8,
               $sformatf("%s: first transfer after reset completed %0d cycles after rst_n rose, expected the third to the ninth edge",
                         what, done_cycle - rise_cycle));
      if (!first_write) begin
        tb_check(first_data == 32'h4C50_4D43,
                 $sformatf("%s: ID read in the first cycle after reset returned 0x%08h", what,
                           first_data));
      end
    end
    u_apb.gap_max = 2;
    u_apb.hold_in_reset = 1'b0;
    tb_check(apb_ready_violations == 0,
             $sformatf("%s: PREADY high in %0d cycles of reset or the first cycle after it", what,
                       apb_ready_violations));

    // Check reset values
    if (hold && write && addr == RegScratch) begin
      qr_expect_reg(RegScratch, wdata, '1, {what, ": SCRATCH written after the reset"});
    end else begin
      qr_expect_reg(RegScratch, (!hold && first_write) ? scratch_value : 32'h0, '1,
                    {what, ": SCRATCH"});
    end
    qr_expect_reg(RegIrqEnable, 32'h0, '1, {what, ": IRQ_ENABLE"});
    qr_expect_reg(RegIrqStatus, 32'h0, 32'hFFFF_FFFD, {what, ": IRQ_STATUS"});
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      qr_expect_reg(RegWeightBase + 16'(4 * h), 32'h1, '1, {what, ": WEIGHT"});
    end
    qr_expect_reg(RegMbCommand, 32'h0, '1, {what, ": MB_COMMAND"});
    qr_expect_reg(RegErrLevel, 32'h0, '1, {what, ": ERR_LEVEL"});
    cfg_wait_ready();
    qr_expect_reg(RegMbStatus, 32'h2, 32'h3, {what, ": MB_STATUS after READY"});
  endtask

  task automatic test_apb_reset();
    mb_rc_e rc;

    u_watchdog.set_limit(150000);
    bring_up();

    // Writes met by a reset
    for (int phase = 0; phase < 2; phase++) begin
      for (int hold = 0; hold < 2; hold++) begin
        cfg_write(RegScratch, 32'hA5A5_0000 | (2 * phase + hold));
        cfg_write(RegIrqEnable, 32'hF);
        cfg_write(RegWeightBase, 32'h7);
        apb_reset_case(1'b1, RegScratch, 32'h1234_5678 + phase, phase, hold, phase == 0,
                       "SCRATCH write");
      end
    end

    // Reads met by a reset
    for (int hold = 0; hold < 2; hold++) begin
      cfg_write(RegScratch, 32'h0BAD_F00D);
      apb_reset_case(1'b0, RegScratch, 32'h0, 1, hold, 1'b1, "SCRATCH read");
    end
    apb_reset_case(1'b0, RegId, 32'h0, 0, 1'b1, 1'b0, "ID read");

    // Abandoned doorbell
    cfg_write(RegMbCommand, 32'(MB_NOP));
    apb_reset_case(1'b1, RegMbDoorbell, 32'h1, 1, 1'b0, 1'b0, "MB_DOORBELL write");
    cfg_mailbox(MB_NOP, 0, 0, 0, 0, rc);
    tb_check(rc == MB_RC_OK, $sformatf("NOP after the cut doorbell returned %s", rc.name()));

    // The device still serves traffic
    setup_default();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      fork
        automatic int hh = h;
        host_stream(hh, 200);
      join_none
    end
    wait fork;
    hosts_wait_idle();
  endtask
