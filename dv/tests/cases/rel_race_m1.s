; Setting write right ahead of the release, for top_release_setting_race

.include "abi.inc"

.redirect job_done_release -> p_release

p_release:
    movr r2, regs.param14
    setc
    movw phy.rd_vref[lane 0], r2
    wrel

.include "rel_race.inc"
