+incdir+${CPT_ROOT}/rtl/mcs
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_pick.sv
${CPT_ROOT}/dv/mcs/unit/pick/tb_cpt_mcs_pick.sv
