# Round-robin grant bound

[tasks]
n2
n3
n5
n9

[options]
mode prove

[engines]
abc pdr

[script]
n2: read_slang lpc_rr_arb.sv lpc_rr_arb_formal.sv --top lpc_rr_arb_formal -G N=2
n3: read_slang lpc_rr_arb.sv lpc_rr_arb_formal.sv --top lpc_rr_arb_formal -G N=3
n5: read_slang lpc_rr_arb.sv lpc_rr_arb_formal.sv --top lpc_rr_arb_formal -G N=5
n9: read_slang lpc_rr_arb.sv lpc_rr_arb_formal.sv --top lpc_rr_arb_formal -G N=9
prep -top lpc_rr_arb_formal

[files]
../../rtl/common/lpc_rr_arb.sv
lpc_rr_arb_formal.sv
