# Home source arbiter bound

[tasks]
h2
h4

[options]
mode prove

[engines]
abc scorr; pdr

[script]
h2: read_slang lpc_pkg.sv lpc_rr_arb.sv lpc_home_arb.sv lpc_home_arb_formal.sv --top lpc_home_arb_formal -G NUM_HOSTS=2
h4: read_slang lpc_pkg.sv lpc_rr_arb.sv lpc_home_arb.sv lpc_home_arb_formal.sv --top lpc_home_arb_formal -G NUM_HOSTS=4
prep -top lpc_home_arb_formal

[files]
../../rtl/lpc_pkg.sv
../../rtl/common/lpc_rr_arb.sv
../../rtl/home/lpc_home_arb.sv
lpc_home_arb_formal.sv
