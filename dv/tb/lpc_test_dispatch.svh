// Test dispatch

  // Test arithmetic mixes 32-bit and 64-bit integers, and every value stays far
  // inside both ranges, so width warnings are off for the test bodies.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  `include "test_private_read.svh"
  `include "test_private_write.svh"
  `include "test_forwarding.svh"
  `include "test_same_line_hosts.svh"
  `include "test_deny.svh"
  `include "test_dup_tag.svh"
  `include "test_tag_reuse.svh"
  `include "test_decode_race.svh"
  `include "test_miss_hold.svh"
  `include "test_media_poison.svh"
  `include "test_axi_backpressure.svh"
  `include "test_interleave3_top.svh"
  `include "test_interleave_sweep.svh"
  `include "test_reset_traffic.svh"
  `include "test_random.svh"
  `include "test_perf_read.svh"
  `include "test_latency.svh"
  `include "test_reads_in_flight.svh"
  `include "test_same_line_race.svh"
  `include "test_home_stall.svh"
  `include "test_default_build.svh"
  `include "cfg_tests.svh"
  `include "lpc_qos_ras_tasks.svh"
  `include "test_qos_isolation.svh"
  `include "test_qos_isolation_sweep.svh"
  `include "test_qos_drs_hold.svh"
  `include "test_qos_drs_forward.svh"
  `include "test_qos_forward_copy.svh"
  `include "test_qos_weights.svh"
  `include "test_qos_regulation.svh"
  `include "test_qos_regulation_low.svh"
  `include "test_qos_level.svh"
  `include "test_qos_edges.svh"
  `include "test_qos_reset.svh"
  `include "test_ras_record_loss.svh"
  `include "test_apb_reset.svh"
  `include "test_apb_irq.svh"
  `include "test_ras_scrub.svh"
  `include "test_ras_poison.svh"
  `include "test_ras_ce.svh"
  `include "test_sf_common.svh"
  `include "test_sf_dirty.svh"
  `include "test_sf_writeback.svh"
  `include "test_sf_evict.svh"
  `include "test_sf_order.svh"
  `include "test_sf_release.svh"
  `include "test_sf_birsp.svh"
  `include "test_sf_random.svh"
  `include "test_sf_stray.svh"
  `include "test_sf_drs_withhold.svh"
  `include "test_sf_reset_bi.svh"
  `include "test_sf_model_bi.svh"
  `include "test_reset_birsp.svh"
  `include "test_sf_way_wait.svh"
  `include "test_ras_media_drop.svh"
  `include "lpc_isolation_monitors.svh"
  `include "test_qos_hold_common.svh"
  `include "test_qos_hold_credits.svh"
  `include "test_qos_quota_lower.svh"
  `include "test_qos_shared_hold.svh"
  `include "test_media_bg_bound.svh"
  `include "test_reads_in_flight_orders.svh"
  `include "test_qos_reserve_regs.svh"
  `include "test_birsp_flood.svh"
  `include "test_qos_bg_reserve.svh"
  `include "test_qos_scrub_rbuf_full.svh"
  `include "test_regs_header.svh"
  `include "test_credit_return.svh"
  `include "test_ras_timing.svh"
  `include "test_reset_idle.svh"
  `include "test_credit_on_wire.svh"
  `include "test_ras_ce_rearm.svh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */

  // Test name and progress
  string test_sel;
  bit    test_go;
  bit    test_claimed;
  bit    test_done;

  // Each test runs in a process of its own, so the simulator builds one routine per test
  // rather than one routine holding every test.
`define LPC_TEST(NAME) \
  initial begin \
    wait (test_go); \
    if (test_sel == `"NAME`") begin \
      test_claimed = 1'b1; \
      test_``NAME(); \
      test_done = 1'b1; \
    end \
  end

  `LPC_TEST(private_read)
  `LPC_TEST(private_write)
  `LPC_TEST(forwarding)
  `LPC_TEST(same_line_hosts)
  `LPC_TEST(deny)
  `LPC_TEST(dup_tag)
  `LPC_TEST(tag_reuse)
  `LPC_TEST(decode_race)
  `LPC_TEST(media_poison)
  `LPC_TEST(axi_backpressure)
  `LPC_TEST(interleave3_top)
  `LPC_TEST(reset_traffic)
  `LPC_TEST(random)
  `LPC_TEST(perf_read)
  `LPC_TEST(perf_mix)
  `LPC_TEST(latency)
  `LPC_TEST(reads_in_flight)
  `LPC_TEST(same_line_race)
  `LPC_TEST(home_stall)
  `LPC_TEST(default_build)
  `LPC_TEST(qos_isolation)
  `LPC_TEST(qos_isolation_sweep)
  `LPC_TEST(qos_isolation_burst)
  `LPC_TEST(qos_drs_hold)
  `LPC_TEST(qos_drs_forward)
  `LPC_TEST(qos_forward_copy)
  `LPC_TEST(qos_weights)
  `LPC_TEST(qos_regulation)
  `LPC_TEST(qos_regulation_low)
  `LPC_TEST(qos_level)
  `LPC_TEST(qos_edges)
  `LPC_TEST(qos_reset)
  `LPC_TEST(ras_record_loss)
  `LPC_TEST(apb_reset)
  `LPC_TEST(apb_irq)
  `LPC_TEST(ras_scrub_rate)
  `LPC_TEST(ras_scrub_corner)
  `LPC_TEST(ras_poison_host)
  `LPC_TEST(ras_poison_scrub)
  `LPC_TEST(ras_poison_sanitize)
  `LPC_TEST(ras_poison_partial)
  `LPC_TEST(ras_poison_deny)
  `LPC_TEST(ras_ce)
  `LPC_TEST(sf_dirty_read_release)
  `LPC_TEST(sf_pipe_dirty_read_release)
  `LPC_TEST(sf_read_dirty_other)
  `LPC_TEST(sf_birsp_dirty_poison)
  `LPC_TEST(sf_crossing_writeback)
  `LPC_TEST(sf_eviction_hazard)
  `LPC_TEST(sf_victim_lost_write)
  `LPC_TEST(sf_victim_read_overtaken)
  `LPC_TEST(sf_victim_second_bi)
  `LPC_TEST(sf_eviction_writeback)
  `LPC_TEST(sf_evict_all_busy)
  `LPC_TEST(sf_evict_dirty)
  `LPC_TEST(sf_p2_events)
  `LPC_TEST(sf_write_after_holders)
  `LPC_TEST(sf_read_behind_bi_write)
  `LPC_TEST(sf_release_in_flight)
  `LPC_TEST(sf_sanitize_dirty)
  `LPC_TEST(sf_birsp_same_cycle)
  `LPC_TEST(sf_birsp_unexpected)
  `LPC_TEST(sf_no_filter)
  `LPC_TEST(sf_random)
  `LPC_TEST(sf_stray_birsp)
  `LPC_TEST(sf_drs_withhold)
  `LPC_TEST(sf_sanitize_evict)
  `LPC_TEST(sf_reset_evict)
  `LPC_TEST(miss_hold)
  `LPC_TEST(interleave_sweep)
  `LPC_TEST(sf_reset_bi)
  `LPC_TEST(sf_dirty_poison_or)
  `LPC_TEST(sf_dirty_write_refused)
  `LPC_TEST(sf_holder_after_poison)
  `LPC_TEST(sf_poison_wrp_full_mask)
  `LPC_TEST(reset_birsp)
  `LPC_TEST(sf_way_wait)
  `LPC_TEST(ras_media_drop)
  `LPC_TEST(qos_hold_credits)
  `LPC_TEST(qos_quota_lower)
  `LPC_TEST(qos_shared_hold)
  `LPC_TEST(media_bg_bound)
  `LPC_TEST(reads_in_flight_orders)
  `LPC_TEST(qos_reserve_regs)
  `LPC_TEST(birsp_flood)
  `LPC_TEST(qos_bg_reserve)
  `LPC_TEST(qos_scrub_rbuf_full)
  `LPC_TEST(regs_header)
  `LPC_TEST(credit_return)
  `LPC_TEST(ras_record_bound)
  `LPC_TEST(ras_ce_timing)
  `LPC_TEST(cfg_decoder_lock)
  `LPC_TEST(reset_idle)
  `LPC_TEST(req_on_credit)
  `LPC_TEST(birsp_on_credit)
  `LPC_TEST(ras_ce_rearm)

  // Hand on other names
  initial begin
    bit handled;
    wait (test_go);
    @(posedge clk);
    if (!test_claimed) begin
      run_cfg_test(test_sel, handled);
      if (!handled) begin
        $display("ERROR: unknown test %s", test_sel);
        $display("TEST FAILED");
        $fatal(1, "unknown test");
      end
      test_done = 1'b1;
    end
  end

  // Run the named test
  task automatic run_test(string name);
    u_watchdog.set_limit(150000);
    test_sel = name;
    test_go = 1'b1;
    wait (test_done);
  endtask
