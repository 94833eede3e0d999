// Lena-PMC default build, packages first

rtl/lpc_pkg.sv
rtl/host/lpc_host_pkg.sv

// Common cells
rtl/common/lpc_reset_sync.sv
rtl/common/lpc_fifo.sv
rtl/common/lpc_rr_arb.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/lpc_ram_1rw.sv
rtl/common/lpc_ram_1r1w.sv
rtl/common/lpc_credit_tx.sv
rtl/common/lpc_credit_rx.sv

// Host side
rtl/host/lpc_div3.sv
rtl/host/lpc_tag_table.sv
rtl/host/lpc_dec_commit.sv
rtl/host/lpc_dec_reverse.sv
rtl/host/lpc_addr_decode.sv
rtl/host/lpc_host_port.sv
rtl/host/lpc_qos_regulator.sv
rtl/host/lpc_xbar_queue.sv
rtl/host/lpc_req_xbar_row.sv
rtl/host/lpc_req_xbar.sv
rtl/host/lpc_rsp_xbar_column.sv
rtl/host/lpc_rsp_xbar.sv
rtl/host/lpc_host_side.sv

// Home slice
rtl/home/lpc_linked_fifos.sv
rtl/home/lpc_media_queues.sv
rtl/home/lpc_media_side.sv
rtl/home/lpc_media_read.sv
rtl/home/lpc_media_write.sv
rtl/home/lpc_media_records.sv
rtl/home/lpc_firewall.sv
rtl/home/lpc_snoop_filter.sv
rtl/home/lpc_bi_engine.sv
rtl/home/lpc_tracker_cam.sv
rtl/home/lpc_tracker_rsp.sv
rtl/home/lpc_tracker_count.sv
rtl/home/lpc_tracker_bank.sv
rtl/home/lpc_tracker_events.sv
rtl/home/lpc_tracker.sv
rtl/home/lpc_home_arb.sv
rtl/home/lpc_home_pipe.sv
rtl/home/lpc_media_dispatch.sv
rtl/home/lpc_data_buf.sv
rtl/home/lpc_home_rsp.sv
rtl/home/lpc_home_reserve.sv
rtl/home/lpc_home_quota.sv
rtl/home/lpc_home_rbuf_quota.sv
rtl/home/lpc_home_level.sv
rtl/home/lpc_home_pipe_sf.sv
rtl/home/lpc_home_media.sv
rtl/home/lpc_home.sv

// Configuration
rtl/cfg/lpc_ras.sv
rtl/cfg/lpc_sanitize.sv
rtl/cfg/lpc_scrub.sv
rtl/cfg/lpc_capacity.sv
rtl/cfg/lpc_mailbox.sv
rtl/cfg/lpc_regs_dec.sv
rtl/cfg/lpc_regs_qos.sv
rtl/cfg/lpc_regs_ras.sv
rtl/cfg/lpc_regs.sv
rtl/cfg/lpc_config.sv

// Top level
rtl/lpc_top.sv
