; Job end with an MR6 write right before the release, while the leveling
; routine's owed refreshes are still being paid back

.include "abi.inc"

.redirect job_done_release -> p_release

p_release:
    movr r2, regs.param6
    mrs mr6, r2
    wrel
    li r2, ST_DONE
    or r2, r2, r12
    stat status, r2, end
    stat irq, IRQ_DONE
    rwr RES_PROGRESS(r0), r0
    jmp idle_return
