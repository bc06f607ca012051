${CPT_ROOT}/rtl/cpt_pat_prbs.sv
${CPT_ROOT}/rtl/cpt_pat_queue.sv
${CPT_ROOT}/rtl/cpt_pat_cmp.sv
${CPT_ROOT}/rtl/cpt_pat.sv
