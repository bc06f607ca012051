[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 6
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/mcs rtl/mcs/cpt_mcs_pkg.sv rtl/mcs/cpt_mcs_ecc_enc.sv rtl/mcs/cpt_mcs_ecc_dec.sv rtl/mcs/cpt_mcs_ecc.sv cpt_mcs_ecc_fv.sv --top cpt_mcs_ecc_fv
prep -top cpt_mcs_ecc_fv
async2sync

[files]
rtl/mcs/cpt_mcs_pkg.sv ../../rtl/mcs/cpt_mcs_pkg.sv
rtl/mcs/cpt_mcs_ecc_enc.sv ../../rtl/mcs/cpt_mcs_ecc_enc.sv
rtl/mcs/cpt_mcs_ecc_dec.sv ../../rtl/mcs/cpt_mcs_ecc_dec.sv
rtl/mcs/cpt_mcs_ecc.sv ../../rtl/mcs/cpt_mcs_ecc.sv
rtl/mcs/cpt_mcs_assert.svh ../../rtl/mcs/cpt_mcs_assert.svh
cpt_mcs_ecc_fv.sv
