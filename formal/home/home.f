// Home proof files

lpc_pkg.sv
lpc_fifo.sv
lpc_rr_arb.sv
fakeram7_256x32.sv
fakeram7_2048x39.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
lpc_ram_1rw.sv
lpc_ram_1r1w.sv
lpc_linked_fifos.sv
lpc_media_queues.sv
lpc_media_side.sv
lpc_media_read.sv
lpc_media_write.sv
lpc_media_records.sv
lpc_firewall.sv
lpc_snoop_filter.sv
lpc_bi_engine.sv
lpc_tracker_cam.sv
lpc_tracker_count.sv
lpc_tracker_bank.sv
lpc_tracker_events.sv
lpc_tracker_rsp.sv
lpc_tracker.sv
lpc_home_arb.sv
lpc_home_pipe.sv
lpc_media_dispatch.sv
lpc_data_buf.sv
lpc_home_rsp.sv
lpc_home_reserve.sv
lpc_home_quota.sv
lpc_home_rbuf_quota.sv
lpc_home_level.sv
lpc_home_pipe_sf.sv
lpc_home_media.sv
lpc_home.sv
lpc_home_formal.sv
