; Lane join: the edge unit's lane mask is written again from PARAM15 after
; SWEEP and before the sweep's wait, PARAM14 cycles into the sweep. Leveling
; and gate sweeps are both redirected. The leveling check takes its mask from
; PARAM7, so a lane that joined is judged as outside the job's mask and a
; lane that left as inside it.

.include "abi.inc"

.redirect wl_cfg -> p_wl_cfg
.redirect wl_check -> p_wl_check
.redirect rg_enter -> p_rg_enter

p_wl_cfg:
    movr r2, regs.param9
    andi r3, r2, TAP_MASK
    movw edge.start_tap, r3
    shri r3, r2, 8
    andi r3, r3, TAP_MASK
    movw edge.end_tap, r3
    movr r3, regs.param8
    movw edge.bursts, r3
    movr r3, regs.param7
    movw edge.lane_mask, r3
    sweep level
    movr r3, regs.param14
    waitt r3

p_wl_join:
    movr r3, regs.param15
    movw edge.lane_mask, r3
    jmp wl_wait

; The sweep has ended, so the mask written here only trims PARAM7 to the
; lanes of the build
p_wl_check:
    li r1, LANE_MASK_ALL
    movw edge.lane_mask, r1
    movr r8, edge.lane_mask
    movr r1, regs.param7
    and r8, r8, r1
    li r3, RES_WL
    call lane_found

p_wl_found:
    jmp wl_found

p_rg_enter:
    movw edge.gate_offset, r5
    movr r1, regs.param3
    ori r1, r1, MR3_MPR_ENABLE
    mrs mr3, r1
    sweep gate
    movr r3, regs.param14
    waitt r3

p_rg_join:
    movr r3, regs.param15
    movw edge.lane_mask, r3
    jmp rg_wait
