-f ${CPT_ROOT}/rtl/cpt_top.f
${CPT_ROOT}/dv/tests/dpi/tb_cpt_regs_dpi.sv
${CPT_ROOT}/dv/tests/dpi/cpt_regs_test.c
