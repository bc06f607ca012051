+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_pkg.sv
-f ${CPT_ROOT}/rtl/cpt_seq.f
${CPT_ROOT}/dv/unit/seq/tb_cpt_seq.sv
