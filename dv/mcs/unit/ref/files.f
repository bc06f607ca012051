+incdir+${CPT_ROOT}/rtl/mcs
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_bank.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_ref.sv
${CPT_ROOT}/dv/mcs/unit/ref/tb_cpt_mcs_ref.sv
