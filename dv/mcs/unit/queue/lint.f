+incdir+${CPT_ROOT}/rtl/mcs
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_queue.sv
${CPT_ROOT}/rtl/mcs/cpt_mcs_intake.sv
