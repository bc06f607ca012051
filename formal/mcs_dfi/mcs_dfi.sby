[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 36
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/mcs rtl/mcs/cpt_mcs_pkg.sv rtl/mcs/cpt_mcs_dfi.sv cpt_mcs_dfi_fv.sv --top cpt_mcs_dfi_fv
prep -top cpt_mcs_dfi_fv
async2sync

[files]
rtl/mcs/cpt_mcs_pkg.sv ../../rtl/mcs/cpt_mcs_pkg.sv
rtl/mcs/cpt_mcs_dfi.sv ../../rtl/mcs/cpt_mcs_dfi.sv
rtl/mcs/cpt_mcs_assert.svh ../../rtl/mcs/cpt_mcs_assert.svh
cpt_mcs_dfi_fv.sv
