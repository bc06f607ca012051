[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/mcs rtl/mcs/cpt_mcs_pkg.sv rtl/mcs/cpt_mcs_intake.sv rtl/mcs/cpt_mcs_queue.sv cpt_mcs_queue_fv.sv --top cpt_mcs_queue_fv
prep -top cpt_mcs_queue_fv
async2sync

[files]
rtl/mcs/cpt_mcs_pkg.sv ../../rtl/mcs/cpt_mcs_pkg.sv
rtl/mcs/cpt_mcs_intake.sv ../../rtl/mcs/cpt_mcs_intake.sv
rtl/mcs/cpt_mcs_queue.sv ../../rtl/mcs/cpt_mcs_queue.sv
rtl/mcs/cpt_mcs_assert.svh ../../rtl/mcs/cpt_mcs_assert.svh
cpt_mcs_queue_fv.sv
