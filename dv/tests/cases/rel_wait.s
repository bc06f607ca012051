; Job end that releases the window and waits for the next command in the
; same block, so the wait's checkpoint alone must end the window and drain
; the status, the interrupt cause and the progress record

.include "abi.inc"

.redirect job_done_release -> p_done

p_done:
    wrel
    li r2, ST_DONE
    or r2, r2, r12
    stat status, r2, end
    stat irq, IRQ_DONE
    rwr RES_PROGRESS(r0), r0
    waite cmd

p_next:
    movr r1, regs.cmd
    li r13, STAGE_WL
    jmp dispatch_job
