+incdir+${CPT_ROOT}/rtl
${CPT_ROOT}/rtl/cpt_pkg.sv
${CPT_ROOT}/rtl/cpt_ucode_pkg.sv
-f ${CPT_ROOT}/rtl/cpt_seq.f
-f ${CPT_ROOT}/rtl/cpt_cfc.f
${CPT_ROOT}/rtl/cpt_patch_pkg.sv
${CPT_ROOT}/rtl/cpt_patch_cam.sv
${CPT_ROOT}/dv/fault/tb_cpt_fault.sv
