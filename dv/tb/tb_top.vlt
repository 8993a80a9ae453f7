`verilator_config

// Count lines and branches in the design only, because the coverage report reads nothing else and
// the counters slow every testbench class
coverage_off -file "dv/*"
