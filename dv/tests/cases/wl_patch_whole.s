; Leveling patch: replaces the sweep configuration block with an
; equivalent sequence in a different order

.include "abi.inc"

.redirect wl_cfg -> p_cfg

p_cfg:
    movr r3, regs.param7
    movw edge.lane_mask, r3
    movr r3, regs.param8
    movw edge.bursts, r3
    movr r2, regs.param9
    shri r3, r2, 8
    andi r3, r3, TAP_MASK
    movw edge.end_tap, r3
    andi r3, r2, TAP_MASK
    movw edge.start_tap, r3
    sweep level
    jmp wl_wait
