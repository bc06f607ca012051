; Catalpa-PTS ROM microcode
;
; Register use: r0 holds zero (set at reset and recovery), r1 to r7 are
; scratch, r8 and r9 hold lane masks inside a job, r10 to r12 belong to the
; recovery routine and r12 carries a job code into the common exits.

.include "abi.inc"

.export reset, recovery, init, idle_return, idle, idle_cmd, idle_track
.export rec_halt, dispatch_job, job_wl, wl_enter, wl_cfg, wl_wait
.export wl_results, wl_check, wl_exit, job_track, job_unsupported

.protected begin

.org 0x000
reset:
    jmp init

; Recovery: give the bus back first, then retry, fail or halt
.org 0x004
recovery:
    li r0, 0
    movr r10, cfc.consecutive
    movr r11, cfc.last_class
    rrd r12, RES_PROGRESS(r0)
    andi r12, r12, 0xFF
    movr r1, dce.win_kind
    cmpi r1, WIN_NONE
    br z, rec_decide

rec_owned:
    cmpi r1, WIN_UPDATE
    br z, rec_release

; An update window allows no DRAM command, so the mode registers are
; restored only in a training or tracking window.
rec_modes:
    movr r2, regs.param1
    mrs mr1, r2
    movr r2, regs.param3
    mrs mr3, r2
    movr r2, regs.param6
    mrs mr6, r2
    dcmd unhold

rec_release:
    wrel

rec_decide:
    movr r2, regs.err_limit
    cmp r10, r2
    br ge, rec_fatal

rec_abort_check:
    cmpi r11, ERR_ABORT
    br z, rec_aborted

rec_job_check:
    cmpi r12, JOB_NONE
    br z, idle_return

rec_retry_check:
    movr r2, regs.retry_limit
    cmp r2, r10
    br lt, rec_give_up

rec_retry:
    mov r1, r12
    jmp dispatch_job

rec_give_up:
    li r2, ST_FAILED | WHY_ERROR
    jmp rec_fail

rec_aborted:
    li r2, ST_FAILED | WHY_ABORT

rec_fail:
    or r2, r2, r12
    stat status, r2, end
    stat irq, IRQ_FAILED
    rwr RES_PROGRESS(r0), r0
    jmp idle_return

; No job end here, so the consecutive count stays visible after the halt
rec_fatal:
    li r2, ST_FAILED | WHY_FATAL
    or r2, r2, r12
    stat status, r2
    stat irq, IRQ_FAILED
    jmp rec_halt

rec_halt:
    halt

; Reset entry
init:
    li r0, 0
    rwr RES_PROGRESS(r0), r0
    jmp idle_return

; Idle loops, the swap safe points
idle_return:
    movr r1, regs.track_cfg
    andi r1, r1, 1
    cmpi r1, 0
    br nz, idle_track

idle:
    waite cmd

idle_cmd:
    movr r1, regs.cmd
    jmp dispatch_job

idle_track:
    waite cmd, tick

; A command and a tick in the same wait run the command, and the tick is lost
idle_track_event:
    movr r1, seq.events
    andi r1, r1, EV_CMD
    cmpi r1, 0
    br nz, idle_cmd

idle_tick:
    jmp job_track

.protected end

; ---------------------------------------------------------------------------
; Command dispatch, r1 holds the command code

dispatch_job:
    cmpi r1, JOB_WL
    br z, job_wl

disp_rg:
    cmpi r1, JOB_RG
    br z, job_rg

disp_re:
    cmpi r1, JOB_RE
    br z, job_re

disp_we:
    cmpi r1, JOB_WE
    br z, job_we

disp_full:
    cmpi r1, JOB_FULL
    br z, job_full

disp_track:
    cmpi r1, JOB_TRACK
    br z, job_trk_cfg

disp_apply:
    cmpi r1, JOB_APPLY
    br z, job_apply

disp_unknown:
    andi r12, r1, 0xFF
    jmp job_unsupported

; Jobs not in this ROM; each has its own block for a patch to replace
job_rg:
    li r12, JOB_RG
    jmp job_unsupported

job_re:
    li r12, JOB_RE
    jmp job_unsupported

job_we:
    li r12, JOB_WE
    jmp job_unsupported

job_full:
    li r12, JOB_FULL
    jmp job_unsupported

job_apply:
    li r12, JOB_APPLY
    jmp job_unsupported

job_unsupported:
    li r2, ST_FAILED | WHY_UNSUPPORTED
    or r2, r2, r12
    stat status, r2, end
    stat irq, IRQ_FAILED
    jmp idle_return

; Tracking enable: the idle loop reads the enable bit on its way back
job_trk_cfg:
    stat status, ST_DONE | JOB_TRACK, end
    stat irq, IRQ_DONE
    jmp idle_return

; ---------------------------------------------------------------------------
; Write leveling

job_wl:
    stat status, ST_RUNNING | JOB_WL
    li r1, JOB_WL | (STEP_START << 8)
    rwr RES_PROGRESS(r0), r1
    wreq training, GRANT_BOUND

wl_granted:
    br nogrant, wl_nogrant

; DDR4 forbids refresh in write-leveling mode, so hold it before MR1
wl_enter:
    li r1, JOB_WL | (STEP_GRANTED << 8)
    rwr RES_PROGRESS(r0), r1
    dcmd hold
    movr r1, regs.param1
    ori r1, r1, MR1_WL_ENABLE
    mrs mr1, r1

wl_cfg:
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

wl_wait:
    waite sweep, refowed

wl_event:
    movr r1, seq.events
    andi r1, r1, EV_SWEEP
    cmpi r1, 0
    br z, wl_payback

wl_results:
    movr r1, edge.lane[0]
    rwr RES_WL + 0(r0), r1
    movr r1, edge.lane[1]
    rwr RES_WL + 1(r0), r1
    movr r1, edge.lane[2]
    rwr RES_WL + 2(r0), r1
    movr r1, edge.lane[3]
    rwr RES_WL + 3(r0), r1
    movr r1, edge.lane[4]
    rwr RES_WL + 4(r0), r1
    li r1, JOB_WL | (STEP_SWEPT << 8)
    rwr RES_PROGRESS(r0), r1

; Gather the found bits into r9 (bit l for lane l) and compare with the mask
wl_check:
    movr r8, regs.param7
    andi r8, r8, LANE_MASK_ALL
    li r9, 0
    movr r1, edge.lane[0]
    shri r1, r1, FOUND_BIT
    andi r1, r1, 0x01
    or r9, r9, r1
    movr r1, edge.lane[1]
    shri r1, r1, FOUND_BIT - 1
    andi r1, r1, 0x02
    or r9, r9, r1
    movr r1, edge.lane[2]
    shri r1, r1, FOUND_BIT - 2
    andi r1, r1, 0x04
    or r9, r9, r1
    movr r1, edge.lane[3]
    shri r1, r1, FOUND_BIT - 3
    andi r1, r1, 0x08
    or r9, r9, r1
    movr r1, edge.lane[4]
    shri r1, r1, FOUND_BIT - 4
    andi r1, r1, 0x10
    or r9, r9, r1
    and r9, r9, r8
    cmp r9, r8
    br nz, wl_notfound

; Apply the taps of the enabled lanes only
wl_apply0:
    andi r1, r8, 0x01
    cmpi r1, 0
    br z, wl_apply1

wl_set0:
    movr r1, edge.lane[0]
    andi r1, r1, TAP_MASK
    movw phy.wr_dqs[lane 0], r1

wl_apply1:
    andi r1, r8, 0x02
    cmpi r1, 0
    br z, wl_apply2

wl_set1:
    movr r1, edge.lane[1]
    andi r1, r1, TAP_MASK
    movw phy.wr_dqs[lane 1], r1

wl_apply2:
    andi r1, r8, 0x04
    cmpi r1, 0
    br z, wl_apply3

wl_set2:
    movr r1, edge.lane[2]
    andi r1, r1, TAP_MASK
    movw phy.wr_dqs[lane 2], r1

wl_apply3:
    andi r1, r8, 0x08
    cmpi r1, 0
    br z, wl_apply4

wl_set3:
    movr r1, edge.lane[3]
    andi r1, r1, TAP_MASK
    movw phy.wr_dqs[lane 3], r1

wl_apply4:
    andi r1, r8, 0x10
    cmpi r1, 0
    br z, wl_commit

wl_set4:
    movr r1, edge.lane[4]
    andi r1, r1, TAP_MASK
    movw phy.wr_dqs[lane 4], r1

; The next checkpoint makes the new taps the recovery point
wl_commit:
    setc
    li r1, JOB_WL | (STEP_APPLIED << 8)
    rwr RES_PROGRESS(r0), r1

wl_exit:
    movr r1, regs.param1
    mrs mr1, r1
    dcmd unhold
    wrel
    stat status, ST_DONE | JOB_WL, end
    stat irq, IRQ_DONE
    rwr RES_PROGRESS(r0), r0
    jmp idle_return

wl_notfound:
    movr r1, regs.param1
    mrs mr1, r1
    dcmd unhold
    wrel
    stat status, ST_FAILED | WHY_NOTFOUND | JOB_WL, end
    stat irq, IRQ_FAILED
    rwr RES_PROGRESS(r0), r0
    jmp idle_return

wl_nogrant:
    stat status, ST_FAILED | WHY_NOGRANT | JOB_WL, end
    stat irq, IRQ_FAILED
    rwr RES_PROGRESS(r0), r0
    jmp idle_return

; Refresh owed: leave leveling mode, let the engine pay back, re-enter.
; The MRS waits for the command queue if the sweep still holds it.
wl_payback:
    movr r1, regs.param1
    mrs mr1, r1
    dcmd unhold

wl_pay_wait:
    waitt PAYBACK_WAIT

wl_pay_check:
    movr r1, dce.owed
    cmpi r1, 0
    br nz, wl_pay_wait

wl_reenter:
    dcmd hold
    movr r1, regs.param1
    ori r1, r1, MR1_WL_ENABLE
    mrs mr1, r1
    jmp wl_wait

; ---------------------------------------------------------------------------
; Tracking pass on an interval tick. The grant bound is TRACK_CFG[31:16];
; a withheld grant skips the interval, which the engine counts.

job_track:
    movr r2, regs.track_cfg
    shri r2, r2, 16
    wreq tracking, r2

trk_granted:
    br nogrant, idle_return

trk_enter:
    movr r1, regs.param3
    ori r1, r1, MR3_MPR_ENABLE
    mrs mr3, r1
    track

trk_wait:
    waite sweep

trk_exit:
    movr r1, regs.param3
    mrs mr3, r1
    setc
    wrel
    jmp idle_return
