-f ${CPT_ROOT}/rtl/cpt_top.f
+incdir+${CPT_ROOT}/dv/tb
+incdir+${CPT_ROOT}/dv/tests
${CPT_ROOT}/dv/tb/cpt_dv_pkg.sv
${CPT_ROOT}/dv/tb/cpt_tlm.sv
${CPT_ROOT}/dv/tb/cpt_apb_bfm.sv
${CPT_ROOT}/dv/tb/cpt_dfi_mc_bfm.sv
${CPT_ROOT}/dv/tb/cpt_ddr4_rank.sv
${CPT_ROOT}/dv/tb/cpt_phy_model.sv
${CPT_ROOT}/dv/tb/cpt_tb_checks.sv
${CPT_ROOT}/dv/tb/cpt_tb_invariants.sv
${CPT_ROOT}/dv/tb/cpt_tb_top.sv
