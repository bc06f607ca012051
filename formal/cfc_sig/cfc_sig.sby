[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl rtl/cpt_pkg.sv rtl/cpt_cfc_sig.sv cpt_cfc_sig_fv.sv --top cpt_cfc_sig_fv
prep -top cpt_cfc_sig_fv
async2sync

[files]
rtl/cpt_pkg.sv ../../rtl/cpt_pkg.sv
rtl/cpt_cfc_sig.sv ../../rtl/cpt_cfc_sig.sv
rtl/cpt_assert.svh ../../rtl/cpt_assert.svh
cpt_cfc_sig_fv.sv
