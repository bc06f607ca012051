[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 48
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl rtl/cpt_pkg.sv rtl/cpt_ucode_pkg.sv rtl/cpt_patch_pkg.sv rtl/cpt_patch_crc.sv rtl/cpt_patch_cam.sv rtl/cpt_patch_verify.sv rtl/cpt_patch.sv cpt_patch_fv.sv --top cpt_patch_fv
prep -top cpt_patch_fv
async2sync

[files]
rtl/cpt_pkg.sv ../../rtl/cpt_pkg.sv
rtl/cpt_ucode_pkg.sv ../../rtl/cpt_ucode_pkg.sv
rtl/cpt_patch_pkg.sv ../../rtl/cpt_patch_pkg.sv
rtl/cpt_patch_crc.sv ../../rtl/cpt_patch_crc.sv
rtl/cpt_patch_cam.sv ../../rtl/cpt_patch_cam.sv
rtl/cpt_patch_verify.sv ../../rtl/cpt_patch_verify.sv
rtl/cpt_patch.sv ../../rtl/cpt_patch.sv
rtl/cpt_assert.svh ../../rtl/cpt_assert.svh
cpt_patch_fv.sv
