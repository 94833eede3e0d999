// Home slice testbench files

rtl/lpc_pkg.sv
rtl/common/lpc_fifo.sv
rtl/common/lpc_rr_arb.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/lpc_ram_1r1w.sv
rtl/common/lpc_ram_1rw.sv
rtl/home/lpc_linked_fifos.sv
rtl/home/lpc_media_queues.sv
rtl/home/lpc_media_side.sv
rtl/home/lpc_media_read.sv
rtl/home/lpc_media_write.sv
rtl/home/lpc_media_records.sv
rtl/home/lpc_media_dispatch.sv
rtl/home/lpc_data_buf.sv
rtl/home/lpc_home_rsp.sv
rtl/home/lpc_home_reserve.sv
rtl/home/lpc_home_quota.sv
rtl/home/lpc_home_rbuf_quota.sv
rtl/home/lpc_home_level.sv
rtl/home/lpc_home_arb.sv
rtl/home/lpc_home_pipe.sv
rtl/home/lpc_firewall.sv
rtl/home/lpc_snoop_filter.sv
rtl/home/lpc_bi_engine.sv
rtl/home/lpc_tracker_cam.sv
rtl/home/lpc_tracker_rsp.sv
rtl/home/lpc_tracker_count.sv
rtl/home/lpc_tracker_bank.sv
rtl/home/lpc_tracker_events.sv
rtl/home/lpc_tracker.sv
rtl/home/lpc_home_pipe_sf.sv
rtl/home/lpc_home_media.sv
rtl/home/lpc_home.sv
dv/checkers/lpc_fifo_chk.sv
dv/checkers/lpc_rr_arb_chk.sv
dv/checkers/lpc_tracker_chk.sv
dv/checkers/lpc_snoop_filter_chk.sv
dv/checkers/lpc_bi_engine_chk.sv
dv/checkers/lpc_home_pipe_chk.sv
dv/checkers/lpc_firewall_chk.sv
dv/checkers/lpc_home_chk.sv
dv/checkers/lpc_home_arb_chk.sv
dv/checkers/lpc_tracker_cam_chk.sv
dv/checkers/lpc_tracker_count_chk.sv
dv/checkers/lpc_home_bind.sv
dv/checkers/lpc_home_pipe_sf_chk.sv
dv/checkers/lpc_sf_bind.sv
dv/checkers/lpc_media_dispatch_chk.sv
dv/checkers/lpc_media_queues_chk.sv
dv/checkers/lpc_media_record_chk.sv
dv/checkers/lpc_data_buf_chk.sv
dv/checkers/lpc_home_rsp_chk.sv
dv/checkers/lpc_linked_fifos_chk.sv
dv/checkers/lpc_media_side_chk.sv
dv/checkers/lpc_media_bind.sv
dv/checkers/lpc_qos_regulator_chk.sv
dv/checkers/lpc_home_reserve_chk.sv
dv/checkers/lpc_home_level_chk.sv
dv/checkers/lpc_rbuf_reserve_chk.sv
dv/checkers/lpc_regs_qos_chk.sv
dv/checkers/lpc_home_quota_chk.sv
dv/checkers/lpc_home_rbuf_quota_chk.sv
dv/checkers/lpc_qos_bind.sv
dv/unit/home/tb_home.sv
