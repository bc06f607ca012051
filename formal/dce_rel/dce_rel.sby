[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
~bmc: read_slang -DSYNTHESIS -I rtl rtl/cpt_pkg.sv rtl/cpt_dce_pkg.sv rtl/cpt_dce_timer.sv rtl/cpt_dce_timing.sv rtl/cpt_dce_banks.sv rtl/cpt_dce_queue.sv rtl/cpt_dce_refresh.sv rtl/cpt_dce_win.sv rtl/cpt_dce_issue.sv rtl/cpt_dce.sv cpt_dce_rel_fv.sv --top cpt_dce_rel_fv
bmc: read_slang -DSYNTHESIS -DPROGRESS -I rtl rtl/cpt_pkg.sv rtl/cpt_dce_pkg.sv rtl/cpt_dce_timer.sv rtl/cpt_dce_timing.sv rtl/cpt_dce_banks.sv rtl/cpt_dce_queue.sv rtl/cpt_dce_refresh.sv rtl/cpt_dce_win.sv rtl/cpt_dce_issue.sv rtl/cpt_dce.sv cpt_dce_rel_fv.sv --top cpt_dce_rel_fv
prep -top cpt_dce_rel_fv
async2sync

[files]
rtl/cpt_pkg.sv ../../rtl/cpt_pkg.sv
rtl/cpt_dce_pkg.sv ../../rtl/cpt_dce_pkg.sv
rtl/cpt_dce_timer.sv ../../rtl/cpt_dce_timer.sv
rtl/cpt_dce_timing.sv ../../rtl/cpt_dce_timing.sv
rtl/cpt_dce_banks.sv ../../rtl/cpt_dce_banks.sv
rtl/cpt_dce_queue.sv ../../rtl/cpt_dce_queue.sv
rtl/cpt_dce_refresh.sv ../../rtl/cpt_dce_refresh.sv
rtl/cpt_dce_win.sv ../../rtl/cpt_dce_win.sv
rtl/cpt_dce_issue.sv ../../rtl/cpt_dce_issue.sv
rtl/cpt_dce.sv ../../rtl/cpt_dce.sv
rtl/cpt_assert.svh ../../rtl/cpt_assert.svh
cpt_dce_rel_fv.sv
