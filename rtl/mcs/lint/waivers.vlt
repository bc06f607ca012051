`verilator_config
// Scheduler lint waivers. Each waiver gives its reason.

// The package holds encodings and helpers that not every unit uses
lint_off -rule UNUSEDPARAM -file "*/rtl/mcs/cpt_mcs_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mcs/cpt_mcs_pkg.sv"

// Assertions sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*/rtl/mcs/cpt_mcs_*.sv"
