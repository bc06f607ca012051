+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_pkg.sv
-f ${CPT_ROOT}/rtl/cpt_regs.f
${CPT_ROOT}/dv/unit/regs/tb_cpt_regs.sv
