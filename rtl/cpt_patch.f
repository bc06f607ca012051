${CPT_ROOT}/rtl/cpt_patch_pkg.sv
${CPT_ROOT}/rtl/cpt_patch_crc.sv
${CPT_ROOT}/rtl/cpt_patch_cam.sv
${CPT_ROOT}/rtl/cpt_patch_verify.sv
${CPT_ROOT}/rtl/cpt_patch.sv
