# The window task is a bounded check, not a proof. It holds for 20 cycles
# from reset at RD_LATENCY 4, which at RD_SLACK 3 is three reads in a row,
# each with its window and answer, and the start of a resynchronization.
# PDR did not close the window rule in 15 minutes, nor k-induction the order
# of dues that the answer order needs above RD_SLACK 0, so the prove task
# proves the answer order at RD_SLACK 0 only.

[tasks]
prove
window
cover

[options]
prove: mode prove
prove: depth 8
window: mode bmc
window: depth 20
cover: mode cover
cover: depth 36
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -I rtl/mcs rtl/mcs/cpt_mcs_pkg.sv rtl/mcs/cpt_mcs_dfi.sv cpt_mcs_dfi_fv.sv --top cpt_mcs_dfi_fv
window: read_slang -DSYNTHESIS -DREAD_WINDOW -DWINDOW_LATENCY=4 -I rtl/mcs rtl/mcs/cpt_mcs_pkg.sv rtl/mcs/cpt_mcs_dfi.sv cpt_mcs_dfi_fv.sv --top cpt_mcs_dfi_fv
cover: read_slang -DSYNTHESIS -DREAD_WINDOW -I rtl/mcs rtl/mcs/cpt_mcs_pkg.sv rtl/mcs/cpt_mcs_dfi.sv cpt_mcs_dfi_fv.sv --top cpt_mcs_dfi_fv
prep -top cpt_mcs_dfi_fv
async2sync

[files]
rtl/mcs/cpt_mcs_pkg.sv ../../rtl/mcs/cpt_mcs_pkg.sv
rtl/mcs/cpt_mcs_dfi.sv ../../rtl/mcs/cpt_mcs_dfi.sv
rtl/mcs/cpt_mcs_assert.svh ../../rtl/mcs/cpt_mcs_assert.svh
cpt_mcs_dfi_fv.sv
