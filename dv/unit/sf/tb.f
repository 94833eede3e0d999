// Snoop filter testbench files

rtl/lpc_pkg.sv
rtl/common/lpc_fifo.sv
rtl/common/lpc_rr_arb.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/lpc_ram_1r1w.sv
rtl/home/lpc_snoop_filter.sv
rtl/home/lpc_bi_engine.sv
dv/checkers/lpc_fifo_chk.sv
dv/checkers/lpc_rr_arb_chk.sv
dv/checkers/lpc_snoop_filter_chk.sv
dv/checkers/lpc_bi_engine_chk.sv
dv/unit/sf/tb_sf_bind.sv
dv/unit/sf/tb_sf.sv
