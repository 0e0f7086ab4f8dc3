`verilator_config

// Coverage counts the RTL only, so testbench and checker code is not instrumented
coverage_off -file "dv/*"
