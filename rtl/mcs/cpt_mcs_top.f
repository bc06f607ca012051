+incdir+${CPT_ROOT}/rtl/mcs
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_rst_sync.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_rf_1r1w.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_queue.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_intake.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_bank.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_pick.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_ref.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_scrub.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_dfi.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_ecc_enc.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_ecc_dec.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_ecc.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_resp.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_regs.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_top.sv
