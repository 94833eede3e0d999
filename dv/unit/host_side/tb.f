// Host side testbench files

rtl/lpc_pkg.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/lpc_ram_1r1w.sv
rtl/common/lpc_fifo.sv
rtl/common/lpc_credit_rx.sv
rtl/common/lpc_credit_tx.sv
rtl/common/lpc_rr_arb.sv
rtl/host/lpc_host_pkg.sv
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
dv/checkers/lpc_fifo_chk.sv
dv/checkers/lpc_ram_1rw_chk.sv
dv/checkers/lpc_ram_1r1w_chk.sv
dv/checkers/lpc_credit_rx_chk.sv
dv/checkers/lpc_credit_tx_chk.sv
dv/checkers/lpc_rr_arb_chk.sv
dv/checkers/lpc_common_bind.sv
dv/checkers/lpc_tag_table_chk.sv
dv/checkers/lpc_host_port_chk.sv
dv/checkers/lpc_addr_decode_chk.sv
dv/checkers/lpc_req_xbar_chk.sv
dv/checkers/lpc_rsp_xbar_chk.sv
dv/checkers/lpc_host_bind.sv
dv/checkers/lpc_qos_regulator_chk.sv
dv/checkers/lpc_home_reserve_chk.sv
dv/checkers/lpc_home_level_chk.sv
dv/checkers/lpc_rbuf_reserve_chk.sv
dv/checkers/lpc_regs_qos_chk.sv
dv/checkers/lpc_home_quota_chk.sv
dv/checkers/lpc_home_rbuf_quota_chk.sv
dv/checkers/lpc_qos_bind.sv
dv/unit/host_side/tb_host_side.sv
