`verilator_config
// Testbench waivers, used together with rtl/lint/waivers.vlt

// The encoders take integer arguments and narrow them into instruction fields
// on purpose, and the model reads only a few fields of its format views.
lint_off -rule WIDTHTRUNC -file "*/dv/unit/seq/tb_cpt_seq.sv"
lint_off -rule WIDTHEXPAND -file "*/dv/unit/seq/tb_cpt_seq.sv"
lint_off -rule UNUSEDSIGNAL -file "*/dv/unit/seq/tb_cpt_seq.sv"
