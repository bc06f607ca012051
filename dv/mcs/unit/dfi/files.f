+incdir+${CPT_ROOT}/rtl/mcs
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_dfi.sv
${CPT_ROOT}/dv/mcs/unit/dfi/tb_cpt_mcs_dfi.sv
