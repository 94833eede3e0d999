// RAM wrapper testbench files

rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/lpc_ram_1rw.sv
rtl/common/lpc_ram_1r1w.sv
rtl/common/lpc_fifo.sv
dv/checkers/lpc_fifo_chk.sv
dv/checkers/lpc_ram_1rw_chk.sv
dv/checkers/lpc_ram_1r1w_chk.sv
dv/checkers/lpc_rr_arb_chk.sv
dv/checkers/lpc_credit_tx_chk.sv
dv/checkers/lpc_credit_rx_chk.sv
dv/checkers/lpc_common_bind.sv
dv/unit/ram/tb_ram_pkg.sv
dv/unit/ram/tb_ram_1r1w_shape.sv
dv/unit/ram/tb_ram_1rw_shape.sv
dv/unit/ram/tb_ram_fifo_shape.sv
dv/unit/ram/tb_ram.sv
