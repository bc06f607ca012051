`verilator_config
// Line and branch points of the RTL only; the testbench code is left out of the build's counters
coverage_off -file "*/dv/*"
