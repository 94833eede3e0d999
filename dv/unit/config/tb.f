// Configuration testbench files

rtl/lpc_pkg.sv
rtl/common/lpc_rr_arb.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/lpc_ram_1rw.sv
rtl/common/lpc_ram_1r1w.sv
rtl/cfg/lpc_ras.sv
rtl/cfg/lpc_sanitize.sv
rtl/cfg/lpc_scrub.sv
rtl/cfg/lpc_capacity.sv
rtl/cfg/lpc_mailbox.sv
rtl/cfg/lpc_regs_dec.sv
rtl/cfg/lpc_regs_qos.sv
rtl/cfg/lpc_regs_ras.sv
rtl/cfg/lpc_regs.sv
rtl/cfg/lpc_config.sv
dv/checkers/lpc_regs_chk.sv
dv/checkers/lpc_regs_dec_chk.sv
dv/checkers/lpc_regs_ras_chk.sv
dv/checkers/lpc_scrub_chk.sv
dv/checkers/lpc_capacity_chk.sv
dv/checkers/lpc_sanitize_chk.sv
dv/checkers/lpc_ras_chk.sv
dv/checkers/lpc_mailbox_chk.sv
dv/checkers/lpc_config_bind.sv
dv/tb/lpc_tb_pkg.sv
dv/tb/lpc_apb_master.sv
+incdir+dv/unit/config
dv/unit/config/tb_config.sv
