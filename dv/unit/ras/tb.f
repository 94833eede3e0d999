// Media-side record testbench files

rtl/lpc_pkg.sv
rtl/common/lpc_fifo.sv
rtl/common/lpc_rr_arb.sv
rtl/home/lpc_linked_fifos.sv
rtl/home/lpc_media_queues.sv
rtl/home/lpc_media_side.sv
rtl/home/lpc_media_read.sv
rtl/home/lpc_media_write.sv
rtl/home/lpc_media_records.sv
rtl/home/lpc_media_dispatch.sv
dv/checkers/lpc_media_record_chk.sv
dv/unit/ras/tb_ras.sv
