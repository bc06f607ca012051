`verilator_config
// Testbench waivers, used together with rtl/mcs/lint/waivers.vlt

// The models keep cycles, entries and banks in integers and compare them with
// the narrower port fields, and the address helpers read one field each.
lint_off -rule WIDTHEXPAND -file "*/dv/mcs/unit/pick/tb_cpt_mcs_pick.sv"
lint_off -rule UNUSEDSIGNAL -file "*/dv/mcs/unit/pick/tb_cpt_mcs_pick.sv"

// The per-cycle model updates its own state in order, inside one clocked block
lint_off -rule BLKSEQ -file "*/dv/mcs/unit/pick/tb_cpt_mcs_pick.sv"
