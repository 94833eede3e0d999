// Media side testbench files

rtl/lpc_pkg.sv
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
rtl/home/lpc_linked_fifos.sv
rtl/home/lpc_media_queues.sv
rtl/home/lpc_media_side.sv
rtl/home/lpc_media_read.sv
rtl/home/lpc_media_write.sv
rtl/home/lpc_media_records.sv
rtl/home/lpc_media_dispatch.sv
rtl/home/lpc_data_buf.sv
rtl/home/lpc_home_rsp.sv
dv/checkers/lpc_fifo_chk.sv
dv/checkers/lpc_ram_1rw_chk.sv
dv/checkers/lpc_ram_1r1w_chk.sv
dv/checkers/lpc_rr_arb_chk.sv
dv/checkers/lpc_credit_tx_chk.sv
dv/checkers/lpc_credit_rx_chk.sv
dv/checkers/lpc_common_bind.sv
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
dv/unit/media/tb_media.sv
