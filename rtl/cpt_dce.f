${CPT_ROOT}/rtl/cpt_dce_pkg.sv
${CPT_ROOT}/rtl/cpt_dce_timer.sv
${CPT_ROOT}/rtl/cpt_dce_timing.sv
${CPT_ROOT}/rtl/cpt_dce_banks.sv
${CPT_ROOT}/rtl/cpt_dce_queue.sv
${CPT_ROOT}/rtl/cpt_dce_refresh.sv
${CPT_ROOT}/rtl/cpt_dce_win.sv
${CPT_ROOT}/rtl/cpt_dce_issue.sv
${CPT_ROOT}/rtl/cpt_dce.sv
