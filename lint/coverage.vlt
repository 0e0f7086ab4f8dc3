`verilator_config

// Coverage counts the RTL only, so testbench and checker code is not instrumented.
// The cover properties of dv/checkers are still counted, because coverage_off
// leaves user coverage on.
coverage_off -file "dv/*"
