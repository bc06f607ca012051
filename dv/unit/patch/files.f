+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_pkg.sv
${CPT_ROOT}/rtl/cpt_ucode_pkg.sv
${CPT_ROOT}/rtl/cpt_ram_1p.sv
-f ${CPT_ROOT}/rtl/cpt_patch.f
${CPT_ROOT}/dv/unit/patch/tb_cpt_patch.sv
