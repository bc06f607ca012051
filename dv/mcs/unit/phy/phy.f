+incdir+${CPT_ROOT}/rtl/mcs
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_regmap_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_apb_bfm.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_dfi_phy.sv
${CPT_ROOT}/dv/mcs/unit/phy/tb_phy.sv
