// QoS testbench files

rtl/lpc_pkg.sv
rtl/host/lpc_qos_regulator.sv
rtl/home/lpc_home_level.sv
rtl/home/lpc_home_reserve.sv
rtl/home/lpc_home_quota.sv
rtl/cfg/lpc_regs_qos.sv
dv/checkers/lpc_qos_regulator_chk.sv
dv/checkers/lpc_home_reserve_chk.sv
dv/checkers/lpc_home_level_chk.sv
dv/checkers/lpc_rbuf_reserve_chk.sv
dv/checkers/lpc_regs_qos_chk.sv
dv/checkers/lpc_home_quota_chk.sv
dv/checkers/lpc_home_rbuf_quota_chk.sv
dv/checkers/lpc_qos_bind.sv
dv/unit/qos/tb_qos.sv
