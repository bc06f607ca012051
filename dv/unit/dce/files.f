+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_pkg.sv
-f ${CPT_ROOT}/rtl/cpt_dce.f
${CPT_ROOT}/dv/unit/dce/tb_cpt_dce.sv
