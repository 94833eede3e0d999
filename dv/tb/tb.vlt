`verilator_config
// Top-level testbench build options

// Keep the design out of the testbench module, so a testbench change leaves the
// design's C++ files as they were and the compiler cache can reuse them
no_inline -module "lpc_top"
