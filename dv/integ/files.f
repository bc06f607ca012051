--timescale 1ns/1ps
-f ${CPT_ROOT}/rtl/cpt_top.f
-f ${CPT_ROOT}/rtl/mcs/cpt_mcs_top.f
+incdir+${CPT_ROOT}/dv/tb
+incdir+${CPT_ROOT}/dv/integ
${CPT_ROOT}/dv/tb/cpt_dv_pkg.sv
${CPT_ROOT}/dv/tb/cpt_apb_bfm.sv
${CPT_ROOT}/dv/tb/cpt_tb_checks.sv
${CPT_ROOT}/dv/tb/cpt_tb_invariants.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_dv_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_regmap_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_host_bfm.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_apb_bfm.sv
${CPT_ROOT}/dv/tb/cpt_ddr4_rank.sv
${CPT_ROOT}/dv/tb/cpt_phy_model.sv
${CPT_ROOT}/dv/integ/tb_integ.sv
