+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_seq_pkg.sv
${CPT_ROOT}/rtl/cpt_seq_alu.sv
${CPT_ROOT}/rtl/cpt_seq_stack.sv
${CPT_ROOT}/rtl/cpt_seq_rf.sv
${CPT_ROOT}/rtl/cpt_seq_decode.sv
${CPT_ROOT}/rtl/cpt_seq_exec.sv
${CPT_ROOT}/rtl/cpt_seq_fetch.sv
${CPT_ROOT}/rtl/cpt_seq.sv
