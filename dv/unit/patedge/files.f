--timescale 1ns/1ps
+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_pkg.sv
-f ${CPT_ROOT}/rtl/cpt_pat.f
-f ${CPT_ROOT}/rtl/cpt_edge.f
${CPT_ROOT}/dv/unit/patedge/tb_cpt_patedge.sv
