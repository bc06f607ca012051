+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_pkg.sv
${CPT_ROOT}/rtl/cpt_rst_sync.sv
${CPT_ROOT}/rtl/cpt_sync.sv
${CPT_ROOT}/rtl/cpt_rst_ctrl.sv
${CPT_ROOT}/rtl/cpt_ram_1p.sv
-f ${CPT_ROOT}/rtl/cpt_ctx.f
${CPT_ROOT}/dv/unit/ctx/tb_cpt_ctx.sv
