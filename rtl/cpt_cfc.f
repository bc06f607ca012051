+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_cfc_sig.sv
${CPT_ROOT}/rtl/cpt_cfc_log.sv
${CPT_ROOT}/rtl/cpt_cfc.sv
