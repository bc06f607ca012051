+incdir+${CPT_ROOT}/rtl/mcs
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_dv_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_host_bfm.sv
${CPT_ROOT}/dv/mcs/unit/tlm/tb_cpt_mcs_tlm.sv
${CPT_ROOT}/dv/mcs/unit/tlm/tb_cpt_mcs_host_loop.sv
