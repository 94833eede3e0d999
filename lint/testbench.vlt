`verilator_config
// Testbench lint waivers

// The RTL is linted on its own in the steps of the shipped and range builds,
// so a testbench step reports testbench files only and each RTL finding once
lint_off -file "*/rtl/*"
lint_off -file "rtl/*"

// The bus models and monitors of dv/tb keep their own state in variables that
// only their clocked process writes and reads, in statement order. They drive
// every design input with a nonblocking assignment.
lint_off -rule BLKSEQ -file "*dv/tb/*"

// The home checker keeps its models of the requests, extents and lines in
// flight in associative arrays, which its clocked process updates in
// statement order
lint_off -rule BLKSEQ -file "*dv/checkers/lpc_home_chk.sv"

// The unit testbenches drive the design's inputs at the falling clock edge, or
// with nonblocking assignments at the rising edge, and their clocked processes
// update their models' state in statement order
lint_off -rule BLKSEQ -file "*dv/unit/*"

// A unit testbench holds the class of its own reference model
lint_off -rule DECLFILENAME -file "*dv/unit/*" -match "*CLASS name*"

// A testbench's rst_n is the design's asynchronous reset, and the
// testbench's own clocked processes also sample it
lint_off -rule SYNCASYNCNET -file "*dv/*" -match "*rst_n*"

// A checker is bound with whole payload structs and reads only the fields
// that its properties need
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*" -match "Bits of signal are not used*"

// Class members that other modules use through a class handle are reported
// as unused or undriven, because the lint does not follow the handles
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/lpc_tb_pkg.sv" -match "Signal is not*"
lint_off -rule UNDRIVEN -file "*dv/tb/lpc_tb_pkg.sv" -match "Signal is not driven*"

// Testbench procedures take host, port, tag and index numbers as int and use
// only their low bits to index arrays
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*" -match "Bits of function variable are not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/*" -match "Bits of function variable are not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/*" -match "Bits of function variable are not used*"

// Tests and procedures receive every output of the tasks they call, including
// outputs that they do not check
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/*" -match "Function variable is not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*" -match "Function variable is not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/*" -match "Function variable is not used*"

// A checker skips the first clock edge with a flop that starts at zero, which
// is safe in a checker because it never reaches synthesis
lint_off -rule PROCASSINIT -file "*dv/checkers/*" -match "*started_q*"

// A package file holds the classes of its package
lint_off -rule DECLFILENAME -file "*dv/tb/lpc_tb_pkg.sv" -match "*CLASS name*"

// The environment class gives its package and its file their name
lint_off -rule DECLFILENAME -file "*dv/tb/lpc_tb_env.sv" -match "*lpc_tb_env_pkg*"

// The environment keeps every build parameter that tb_top passes it, whether
// or not a procedure reads it yet
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/lpc_tb_env.sv" -match "Signal is not used: 'NUM_DECODERS'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/lpc_tb_env.sv" -match "Signal is not used: 'REQ_CREDITS'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/lpc_tb_env.sv" -match "Signal is not used: 'READ_BUF_SLOTS'"

// The load level of a response is advisory, and the host model does not use it
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/lpc_host_bfm.sv" -match "Bits of signal are not used: 'ndr'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/lpc_host_bfm.sv" -match "Bits of signal are not used: 'drs'*"

// The testbench package holds the specification's whole register map, of
// which each testbench uses a part
lint_off -rule UNUSEDPARAM -file "*dv/tb/lpc_tb_pkg.sv"

// The reverse decode model returns a 64-bit line number, of which an HPA line
// uses the low 46 bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/addr_decode/*" -match "Bits of signal are not used: 'hpa_line'*"

// The reset test of tb_top drives hold_in_reset by hierarchical reference,
// and a unit testbench leaves it at its initial zero
lint_off -rule UNDRIVEN -file "*dv/tb/lpc_apb_master.sv" -match "Signal is not driven: 'hold_in_reset'"

// The home testbench names its transactions by int ids, which index a table
// of 2^15 entries
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/home/tb_home.sv" -match "Bits of signal are not used: 'id'*"

// The home model keeps the host mask of each extent and does not read the
// shared bit of a configuration op, which matters only to the snoop filter
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/home/tb_home.sv" -match "Bits of signal are not used: 'op'*"

// The host-side testbench fills its decoder layout through the class handle
lint_off -rule UNDRIVEN -file "*dv/unit/host_side/tb_host_side.sv" -match "Signal is not driven: 'base'"
lint_off -rule UNDRIVEN -file "*dv/unit/host_side/tb_host_side.sv" -match "Signal is not driven: 'size'"
lint_off -rule UNDRIVEN -file "*dv/unit/host_side/tb_host_side.sv" -match "Signal is not driven: 'dpa'"
lint_off -rule UNDRIVEN -file "*dv/unit/host_side/tb_host_side.sv" -match "Signal is not driven: 'ways'"
lint_off -rule UNDRIVEN -file "*dv/unit/host_side/tb_host_side.sv" -match "Signal is not driven: 'gran'"
lint_off -rule UNDRIVEN -file "*dv/unit/host_side/tb_host_side.sv" -match "Signal is not driven: 'targets'"

// The layout model returns 64-bit local line numbers, of which a local line
// uses the low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/host_side/tb_host_side.sv" -match "Bits of signal are not used: 'bi_line'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/host_side/tb_host_side.sv" -match "Bits of signal are not used: 'local_line'*"

// The host-side checker tests the kind of a response on its table entry, and
// reads only the fields of a BIREQ slot that reach the host
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/host_side/tb_host_side.sv" -match "Bits of signal are not used: 'exp'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/host_side/tb_host_side.sv" -match "Bits of signal are not used: 'slot'*"

// The QoS testbench indexes its credit window with an int slot number
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/qos/tb_qos.sv" -match "Bits of signal are not used: 'slot'*"

// The tracker testbench names its transactions by int ids, which index a
// table of 2^15 entries, and its model does not read the shared bit of a
// configuration op, which matters only to the snoop filter
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tracker/tb_tracker.sv" -match "Bits of signal are not used: 'id'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tracker/tb_tracker.sv" -match "Bits of signal are not used: 'op'*"

// The reference model holds the specification's whole register map, of which
// the top-level tests use a part
lint_off -rule UNUSEDPARAM -file "*dv/model/lpc_ref_pkg.sv" -match "Parameter is not used: 'Reg*'"

// The reset test's PREADY watcher counts in statement order in its clocked
// process, and the test's tasks arm it and read its counts between edges
lint_off -rule BLKSEQ -file "*dv/tests/test_apb_reset.svh"

// The port watchers of the release, reset and way-wait tests count in
// statement order in their clocked processes, and the tests read the counts
// between edges
lint_off -rule BLKSEQ -file "*dv/tests/test_cfg_release_reads.svh"
lint_off -rule BLKSEQ -file "*dv/tests/test_reset_birsp.svh"
lint_off -rule BLKSEQ -file "*dv/tests/test_sf_way_wait.svh"
