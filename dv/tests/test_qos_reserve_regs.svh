// Reserve registers

task automatic test_qos_reserve_regs();
  int unsigned entries = HOME_ENTRIES;
  int unsigned reserve = entries / (2 * NUM_HOSTS);
  int unsigned rbuf_reserve = READ_BUF_SLOTS / (2 * NUM_HOSTS);
  int unsigned others;
  logic [31:0] rdata;
  bit          slverr;
  bit          ok;

  if (reserve < 1) reserve = 1;
  if (rbuf_reserve < 1) rbuf_reserve = 1;
  env.cfg_wait_ready();

  // Reset values
  $display("[%0d] reserve reset values %0d and %0d", cycle, reserve, rbuf_reserve);
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    qr_expect_reg(RegTrackerReserve + 16'(4 * h), reserve, '1, "TRACKER_RESERVE after reset");
    qr_expect_reg(RegRbufReserve + 16'(4 * h), rbuf_reserve, '1, "RBUF_RESERVE after reset");
  end
  if (NUM_HOSTS < MaxHosts) begin
    cfgt_expect_unmapped(RegTrackerReserve + 16'(4 * NUM_HOSTS));
    cfgt_expect_unmapped(RegRbufReserve + 16'(4 * NUM_HOSTS));
  end

  // Clamped reserve write
  others = (NUM_HOSTS - 1) * reserve;
  cfg_write(RegTrackerReserve, 32'hFFFF_FFFF);
  qr_expect_reg(RegTrackerReserve, entries - others, '1, "TRACKER_RESERVE[0] written all ones");
  cfg_write(RegRbufReserve, 32'hFFFF_FFFF);
  qr_expect_reg(RegRbufReserve, READ_BUF_SLOTS - (NUM_HOSTS - 1) * rbuf_reserve, '1,
                "RBUF_RESERVE[0] written all ones");
  if (NUM_HOSTS > 1) begin
    cfg_write(RegTrackerReserve + 16'h4, reserve + 1);
    qr_expect_reg(RegTrackerReserve + 16'h4, reserve, '1,
                  "TRACKER_RESERVE[1] raised with nothing left");
  end

  // Lower one, raise another
  cfg_write(RegTrackerReserve, 32'h0);
  qr_expect_reg(RegTrackerReserve, 32'h0, '1, "TRACKER_RESERVE[0] written 0");
  if (NUM_HOSTS > 1) begin
    cfg_write(RegTrackerReserve + 16'h4, entries);
    qr_expect_reg(RegTrackerReserve + 16'h4, entries - (NUM_HOSTS - 2) * reserve, '1,
                  "TRACKER_RESERVE[1] raised into the room of host 0");
  end

  // Strobes and field bits
  cfg_write(RegRbufReserve, 32'h0);
  model.expect_strobe(4'b0010);
  u_apb.transfer(1'b1, RegRbufReserve, 32'hFFFF_0101, 4'b0010, rdata, slverr, ok);
  tb_check(ok && !slverr, "RBUF_RESERVE[0] write with strobes 0010 failed");
  qr_expect_reg(RegRbufReserve, (READ_BUF_SLOTS - (NUM_HOSTS - 1) * rbuf_reserve < 256) ?
                READ_BUF_SLOTS - (NUM_HOSTS - 1) * rbuf_reserve : 256, '1,
                "RBUF_RESERVE[0] after 0x0100 under strobes 0010");
  model.expect_strobe(4'b0001);
  u_apb.transfer(1'b1, RegRbufReserve, 32'hFFFF_FF03, 4'b0001, rdata, slverr, ok);
  tb_check(ok && !slverr, "RBUF_RESERVE[0] write with strobes 0001 failed");
  qr_expect_reg(RegRbufReserve, 32'h3, '1, "RBUF_RESERVE[0] after 0x03 under strobes 0001");

  // Reset brings every reserve back
  reset_dut();
  env.cfg_wait_ready();
  for (int h = 0; h < int'(NUM_HOSTS); h++) begin
    qr_expect_reg(RegTrackerReserve + 16'(4 * h), reserve, '1, "TRACKER_RESERVE after reset");
    qr_expect_reg(RegRbufReserve + 16'(4 * h), rbuf_reserve, '1, "RBUF_RESERVE after reset");
  end
  zeroing_open = FEATURE_DC;
endtask
