# Home firewall and line order

[tasks]
firewall
order

[options]
mode bmc
depth 10

[engines]
# Run the order task on yices. abc bmc3 took over 20 minutes on its ninth
# step after the style renames of the home RTL, which were shown logic
# equivalent, and yices reaches depth 10 in about 30 s.
firewall: abc bmc3
order: smtbmc yices

[script]
firewall: read_slang -f home.f --top lpc_home_formal
# Run the order task with two read-buffer slots, because eight took it past
# the time budget of make formal. formal/media_read proves the order table alone.
order: read_slang -f home.f --top lpc_home_formal -G CHECK_ORDER=1 -G READ_BUF_SLOTS=2
prep -top lpc_home_formal

[files]
home.f
../../rtl/lpc_pkg.sv
../../rtl/common/lpc_fifo.sv
../../rtl/common/lpc_rr_arb.sv
../../rtl/common/macros/fakeram7_256x32.sv
../../rtl/common/macros/fakeram7_2048x39.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_128x64.sv
../../rtl/common/lpc_ram_1rw.sv
../../rtl/common/lpc_ram_1r1w.sv
../../rtl/home/lpc_linked_fifos.sv
../../rtl/home/lpc_media_queues.sv
../../rtl/home/lpc_media_side.sv
../../rtl/home/lpc_media_read.sv
../../rtl/home/lpc_media_write.sv
../../rtl/home/lpc_media_records.sv
../../rtl/home/lpc_firewall.sv
../../rtl/home/lpc_snoop_filter.sv
../../rtl/home/lpc_bi_engine.sv
../../rtl/home/lpc_tracker_cam.sv
../../rtl/home/lpc_tracker_count.sv
../../rtl/home/lpc_tracker_bank.sv
../../rtl/home/lpc_tracker_events.sv
../../rtl/home/lpc_tracker_rsp.sv
../../rtl/home/lpc_tracker.sv
../../rtl/home/lpc_home_arb.sv
../../rtl/home/lpc_home_pipe.sv
../../rtl/home/lpc_media_dispatch.sv
../../rtl/home/lpc_data_buf.sv
../../rtl/home/lpc_home_rsp.sv
../../rtl/home/lpc_home_reserve.sv
../../rtl/home/lpc_home_quota.sv
../../rtl/home/lpc_home_rbuf_quota.sv
../../rtl/home/lpc_home_level.sv
../../rtl/home/lpc_home_pipe_sf.sv
../../rtl/home/lpc_home_media.sv
../../rtl/home/lpc_home.sv
lpc_home_formal.sv
