`verilator_config
// Lint waivers. Each waiver gives its reason.

// The package holds encodings and helpers that not every build uses
lint_off -rule UNUSEDPARAM -file "*/rtl/cpt_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cpt_pkg.sv"

// Assertions in the command engine sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_dce*.sv"

// Assertions in the patch manager sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_patch*.sv"

// Assertions in pattern and compare and the edge unit sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_pat*.sv"
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_edge*.sv"

// Assertions in the sequencer sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_seq*.sv"

// Assertions in the checker sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_cfc*.sv"

// Assertions in the context guard and the registers sample the asynchronous resets in disable iff
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_ctx*.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_regs.sv" -match "*rst_ni*"

// The generated ROM package exports label addresses for testbenches
lint_off -rule UNUSEDPARAM -file "*/rtl/cpt_ucode_pkg.sv"

// The synchronized reset is used as an asynchronous reset and sampled by the
// assertions' disable conditions
lint_off -rule SYNCASYNCNET -file "*/rtl/cpt_rst_sync.sv"
