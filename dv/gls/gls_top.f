// Gate-level file list of tb_top

// The checkers and the bound cover modules are left out, because their targets
// are gone after synthesis. The tag cover module watches the top's ports from
// tb_top and stays, and so do the two cover modules of the model's cases.
// scripts/gls.sh adds the cell models and the netlist.
dv/tb/tb.vlt
+incdir+dv/tb
+incdir+dv/tests
rtl/lpc_pkg.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
dv/coverage/lpc_host_tag_cov.sv
dv/coverage/lpc_ref_bi_cov.sv
dv/coverage/lpc_model_cov.sv
dv/model/lpc_ref_pkg.sv
dv/tb/lpc_tb_pkg.sv
dv/tb/lpc_tb_env.sv
dv/tb/lpc_host_bfm.sv
dv/tb/lpc_axi_mem_bfm.sv
dv/tb/lpc_apb_master.sv
dv/tb/lpc_watchdog.sv
dv/gls/lpc_gls_progress.sv
dv/tb/tb_top.sv
