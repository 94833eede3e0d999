`verilator_config
// Coverage scope

// Count lines and branches of the design only. The testbench, the model and
// the checkers stay uninstrumented, so the test builds keep their speed, while
// the cover points of dv/coverage are counted.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/checkers/*"
coverage_off -file "dv/unit/*"
