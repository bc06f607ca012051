`verilator_config
// Lint waivers. Each waiver gives its reason.

// The package holds encodings and helpers that not every build uses
lint_off -rule UNUSEDPARAM -file "*/rtl/cpt_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cpt_pkg.sv"
