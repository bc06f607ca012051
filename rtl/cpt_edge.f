${CPT_ROOT}/rtl/cpt_edge_point.sv
${CPT_ROOT}/rtl/cpt_edge_sweep.sv
${CPT_ROOT}/rtl/cpt_edge_track.sv
${CPT_ROOT}/rtl/cpt_edge.sv
