// Tracker testbench files

rtl/lpc_pkg.sv
rtl/common/lpc_fifo.sv
rtl/common/lpc_rr_arb.sv
rtl/common/lpc_ram_1r1w.sv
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
dv/checkers/lpc_fifo_chk.sv
dv/checkers/lpc_rr_arb_chk.sv
dv/unit/tracker/tb_tracker.sv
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
