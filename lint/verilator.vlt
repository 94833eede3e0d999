`verilator_config
// Lint waivers

// A package serves several units and every build option, so a lint run of
// one top uses only some of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"

// The last synchronizer stage is the asynchronous reset of the design, so its
// flops are both data and reset by construction
lint_off -rule SYNCASYNCNET -file "*rtl/common/lpc_reset_sync.sv"
// The RAM checker reads the write data, read data and its own flags only in its hold checks, which wrappers built without the read hold leave out
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/lpc_ram_1r1w_chk.sv"
