+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_pkg.sv
${CPT_ROOT}/rtl/cpt_ucode_pkg.sv
${CPT_ROOT}/rtl/cpt_cfc_sig.sv
${CPT_ROOT}/rtl/cpt_cfc_log.sv
${CPT_ROOT}/rtl/cpt_cfc.sv
${CPT_ROOT}/dv/unit/cfc/tb_cpt_cfc.sv
