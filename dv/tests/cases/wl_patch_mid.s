; Leveling patch: enters the result block after its second body word and
; replaces the mode-entry block. Results match the ROM routine.

.include "abi.inc"

.redirect wl_results + 2 -> p_results
.redirect wl_enter -> p_enter

p_enter:
    dcmd hold
    movr r1, regs.param1
    ori r1, r1, MR1_WL_ENABLE
    li r2, STEP_GRANTED << 8
    or r2, r2, r13
    rwr RES_PROGRESS(r0), r2
    mrs mr1, r1
    jmp wl_cfg

; Lane 0 is already read and stored by the ROM block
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
