+incdir+${CPT_ROOT}/rtl/mcs
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_rf_1r1w.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_resp.sv
${CPT_ROOT}/dv/mcs/unit/resp/tb_cpt_mcs_resp.sv
