-f ${CPT_ROOT}/rtl/cpt.f
-f ${CPT_ROOT}/rtl/cpt_seq.f
-f ${CPT_ROOT}/rtl/cpt_cfc.f
-f ${CPT_ROOT}/rtl/cpt_ctx.f
-f ${CPT_ROOT}/rtl/cpt_patch.f
-f ${CPT_ROOT}/rtl/cpt_dce.f
-f ${CPT_ROOT}/rtl/cpt_pat.f
-f ${CPT_ROOT}/rtl/cpt_edge.f
-f ${CPT_ROOT}/rtl/cpt_regs.f
${CPT_ROOT}/rtl/cpt_top.sv
