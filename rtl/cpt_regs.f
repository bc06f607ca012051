${CPT_ROOT}/rtl/cpt_regs.sv
