--timescale 1ns/1ps
-f ${CPT_ROOT}/rtl/mcs/cpt_mcs_top.f
+incdir+${CPT_ROOT}/dv/mcs/tb
+incdir+${CPT_ROOT}/dv/mcs/tests
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_dv_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_regmap_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_host_bfm.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_apb_bfm.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_dfi_phy.sv
${CPT_ROOT}/dv/mcs/tb/tb_mcs.sv
