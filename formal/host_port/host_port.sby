# Host port tags and arbitration

[tasks]
m2

[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang lpc_pkg.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeram7_256x32.sv fakeram7_2048x39.sv lpc_ram_1r1w.sv lpc_fifo.sv lpc_rr_arb.sv lpc_credit_tx.sv lpc_credit_rx.sv lpc_tag_table.sv lpc_host_port.sv lpc_host_port_formal.sv --top lpc_host_port_formal -G NUM_MEDIA=2
prep -top lpc_host_port_formal

[files]
../../rtl/lpc_pkg.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_128x64.sv
../../rtl/common/macros/fakeram7_256x32.sv
../../rtl/common/macros/fakeram7_2048x39.sv
../../rtl/common/lpc_ram_1r1w.sv
../../rtl/common/lpc_fifo.sv
../../rtl/common/lpc_rr_arb.sv
../../rtl/common/lpc_credit_tx.sv
../../rtl/common/lpc_credit_rx.sv
../../rtl/host/lpc_tag_table.sv
../../rtl/host/lpc_host_port.sv
lpc_host_port_formal.sv
