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
read_slang -DSYNTHESIS -I rtl rtl/cpt_pkg.sv rtl/cpt_ctx_wbuf.sv cpt_ctx_wbuf_fv.sv --top cpt_ctx_wbuf_fv
prep -top cpt_ctx_wbuf_fv
async2sync

[files]
rtl/cpt_pkg.sv ../../rtl/cpt_pkg.sv
rtl/cpt_ctx_wbuf.sv ../../rtl/cpt_ctx_wbuf.sv
rtl/cpt_assert.svh ../../rtl/cpt_assert.svh
cpt_ctx_wbuf_fv.sv
