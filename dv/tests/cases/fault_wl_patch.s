; Leveling patch of the fault-injection campaign: the routine's entry and its
; sweep setup are replaced, the setup calls a tap routine in the overlay, and
; the result block is entered after its second body word.

.include "abi.inc"

.redirect wl_enter -> p_enter
.redirect wl_cfg -> p_cfg
.redirect wl_results + 2 -> p_results

p_enter:
    dcmd hold
    movr r1, regs.param1
    ori r1, r1, MR1_WL_ENABLE
    li r2, STEP_GRANTED << 8
    or r2, r2, r13
    rwr RES_PROGRESS(r0), r2
    mrs mr1, r1
    jmp wl_cfg

p_cfg:
    call p_taps

p_cfg_mask:
    movr r3, regs.param8
    movw edge.bursts, r3
    movr r3, regs.param7
    movw edge.lane_mask, r3
    sweep level
    jmp wl_wait

p_taps:
    movr r2, regs.param9
    andi r3, r2, TAP_MASK
    movw edge.start_tap, r3
    shri r3, r2, 8
    andi r3, r3, TAP_MASK
    movw edge.end_tap, r3
    ret

p_results:
    movr r1, edge.lane[1]
    rwr RES_WL + 1(r0), r1
    movr r1, edge.lane[2]
    rwr RES_WL + 2(r0), r1
    movr r1, edge.lane[3]
    rwr RES_WL + 3(r0), r1
    movr r1, edge.lane[4]
    rwr RES_WL + 4(r0), r1
    li r1, STEP_SWEPT << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1
    jmp wl_check
