`verilator_config

// Only the RTL gets line coverage, which keeps the testbench classes fast.
// The cover properties of the checkers are counted all the same.
coverage_off -file "dv/*"
