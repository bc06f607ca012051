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
prove: read_slang -DSYNTHESIS -I rtl/mcs rtl/mcs/cpt_mcs_pkg.sv rtl/mcs/cpt_mcs_ref.sv cpt_mcs_ref_fv.sv --top cpt_mcs_ref_fv
cover: read_slang -DSYNTHESIS -DMCS_REF_COVER -I rtl/mcs rtl/mcs/cpt_mcs_pkg.sv rtl/mcs/cpt_mcs_ref.sv cpt_mcs_ref_fv.sv --top cpt_mcs_ref_fv
prep -top cpt_mcs_ref_fv
async2sync

[files]
rtl/mcs/cpt_mcs_pkg.sv ../../rtl/mcs/cpt_mcs_pkg.sv
rtl/mcs/cpt_mcs_ref.sv ../../rtl/mcs/cpt_mcs_ref.sv
rtl/mcs/cpt_mcs_assert.svh ../../rtl/mcs/cpt_mcs_assert.svh
cpt_mcs_ref_fv.sv
