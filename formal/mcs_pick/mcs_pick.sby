[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/mcs rtl/mcs/cpt_mcs_pkg.sv rtl/mcs/cpt_mcs_pick.sv cpt_mcs_pick_fv.sv --top cpt_mcs_pick_fv
prep -top cpt_mcs_pick_fv
async2sync

[files]
rtl/mcs/cpt_mcs_pkg.sv ../../rtl/mcs/cpt_mcs_pkg.sv
rtl/mcs/cpt_mcs_pick.sv ../../rtl/mcs/cpt_mcs_pick.sv
rtl/mcs/cpt_mcs_assert.svh ../../rtl/mcs/cpt_mcs_assert.svh
cpt_mcs_pick_fv.sv
