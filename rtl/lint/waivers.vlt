`verilator_config
// Lint waivers. Each waiver gives its reason.

// The package holds encodings and helpers that not every build uses
lint_off -rule UNUSEDPARAM -file "*/rtl/cpt_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cpt_pkg.sv"

// Assertions in the command engine sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_dce*.sv"

// Assertions in the patch manager sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_patch*.sv"
