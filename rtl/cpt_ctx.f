${CPT_ROOT}/rtl/cpt_ctx_wbuf.sv
${CPT_ROOT}/rtl/cpt_ctx.sv
