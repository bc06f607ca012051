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

; The ROM block has formed the progress word in r1
p_results:
    rwr RES_PROGRESS(r0), r1
    jmp wl_check
