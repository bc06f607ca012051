+incdir+${CPT_ROOT}/rtl/mcs
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_ecc_enc.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_ecc_dec.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_ecc.sv
${CPT_ROOT}/dv/mcs/unit/ecc/tb_cpt_mcs_ecc.sv
