; Catalpa-PTS ROM microcode
;
; Register use: r0 holds zero (set at reset and recovery), r1 to r7 are
; scratch, r8 and r9 hold lane masks inside a job, r10 to r12 belong to the
; recovery routine and r12 carries a job code into the common exits. r13 is
; the progress record base of the running job (job code and full-training
; stage); on entry to the dispatch it holds the stage to resume from. r14
; and r15 hold the state of a Vref sweep.

.include "abi.inc"

.export reset, recovery, init, idle_return, idle, idle_cmd, idle_track
.export rec_halt, dispatch_job, job_wl, wl_enter, wl_cfg, wl_wait
.export wl_results, wl_check, wl_exit, job_track, job_unsupported
.export job_rg, rt_rg, job_re, rt_re, job_we, rt_we, job_full, job_apply
.export job_trk_cfg, trk_enter, trk_exit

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
    rrd r13, RES_PROGRESS(r0)
    andi r12, r13, 0xFF
    movr r1, dce.win_kind
    cmpi r1, WIN_NONE
    br z, rec_decide

rec_owned:
    cmpi r1, WIN_UPDATE
    br z, rec_release

; An update window allows no DRAM command, so the mode registers are
; restored only in a training or tracking window. MR6 is written only by a
; job that trains VrefDQ, because afterwards the DRAM holds the trained value
; and PARAM6 may still hold the untrained one.
rec_modes:
    movr r2, regs.param1
    mrs mr1, r2
    movr r2, regs.param3
    mrs mr3, r2
    cmpi r12, JOB_WE
    br z, rec_mr6

rec_mr6_full:
    cmpi r12, JOB_FULL
    br nz, rec_unhold

rec_mr6:
    movr r2, regs.param6
    mrs mr6, r2

rec_unhold:
    dcmd unhold

; Wait until the release has taken effect. A retry's request must not meet
; the old window, and the block must not halt while it still holds the bus.
; Owed refreshes are paid ahead of the release, and more fall due while they
; are paid, so the poll count starts again whenever the engine's refresh
; count moves. The bound thus applies after the last refresh.
rec_release:
    wrel

rec_release_restart:
    movr r3, dce.refreshes
    loop lc3, RELEASE_POLLS

rec_release_check:
    movr r1, dce.win_kind
    cmpi r1, WIN_NONE
    br z, rec_decide

rec_release_wait:
    waitt RELEASE_WAIT

rec_release_refresh:
    movr r2, dce.refreshes
    cmp r2, r3
    br nz, rec_release_restart

rec_release_next:
    blc lc3, rec_release_check

rec_decide:
    movr r2, regs.err_limit
    cmp r10, r2
    br ge, rec_fatal

rec_abort_check:
    cmpi r11, ERR_ABORT
    br z, rec_aborted

rec_job_check:
    cmpi r12, JOB_NONE
    br nz, rec_retry_check

; A tracking pass marks the record and is not retried
rec_track_check:
    cmpi r13, STEP_TRACK << 8
    br z, idle_return

; With no record the idle wait may have taken a command that no job has
; recorded yet, so firmware gets job 0 as failed. No job end, so the error
; count goes on toward the halt.
rec_lost:
    li r2, ST_FAILED | WHY_ERROR
    stat status, r2
    stat irq, IRQ_FAILED
    jmp idle_return

rec_retry_check:
    movr r2, regs.retry_limit
    cmp r2, r10
    br lt, rec_give_up

; Full training resumes at the stage of its record; other jobs start over
rec_retry:
    shri r13, r13, STAGE_SHIFT
    andi r13, r13, 0xFF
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
    waite.idle cmd

idle_cmd:
    movr r1, regs.cmd
    li r13, STAGE_WL
    jmp dispatch_job

idle_track:
    waite.idle cmd, tick

; A command and a tick in the same wait run the command, and the tick stays
; pending for the next wait
idle_track_event:
    movr r1, seq.events
    andi r1, r1, EV_CMD
    cmpi r1, 0
    br nz, idle_cmd

; The mark is committed as job_track is entered, so an error anywhere in the
; pass finds it
idle_tick:
    li r1, STEP_TRACK << 8
    rwr RES_PROGRESS(r0), r1
    jmp job_track

.protected end

; ---------------------------------------------------------------------------
; Command dispatch, r1 holds the command code and r13 the stage to resume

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
; Common job steps. r12 holds the job code, r13 the progress record base.

; Open a training window: RUNNING, progress, request. r1 = 0 when granted,
; else the failure reason.
job_open:
    li r1, ST_RUNNING
    or r1, r1, r12
    stat status, r1
    li r1, STEP_START << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1
    wreq training, GRANT_BOUND

job_open_granted:
    br nogrant, job_open_none

job_open_ok:
    li r1, STEP_GRANTED << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1
    li r1, 0
    ret

job_open_none:
    li r1, WHY_NOGRANT
    ret

; Release the window and report. Settings the job keeps were committed with
; SETC, and a routine that fails puts back what it changed, so the release
; finds live equal to committed.
job_done_release:
    wrel
    li r2, ST_DONE
    or r2, r2, r12
    stat status, r2, end
    stat irq, IRQ_DONE
    rwr RES_PROGRESS(r0), r0
    jmp idle_return

job_fail_release:
    wrel

; r1 holds the failure reason
job_fail:
    li r2, ST_FAILED
    or r2, r2, r1
    or r2, r2, r12
    stat status, r2, end
    stat irq, IRQ_FAILED
    rwr RES_PROGRESS(r0), r0
    jmp idle_return

; Sweep range, bursts and lanes from PARAM7 to PARAM9, MPR compare pattern
; and location. Returns r8 = the lane mask as the edge unit took it, which
; drops lanes this build does not have.
sweep_cfg:
    movr r2, regs.param9
    andi r3, r2, TAP_MASK
    movw edge.start_tap, r3
    shri r3, r2, 8
    andi r3, r3, TAP_MASK
    movw edge.end_tap, r3
    movr r3, regs.param8
    andi r3, r3, BURSTS_MASK
    movw edge.bursts, r3
    movr r3, regs.param7
    movw edge.lane_mask, r3
    movr r8, edge.lane_mask
    li r3, MPR_PATTERN
    movw pat.mpr_pattern, r3
    li r3, MPR_LOCATION
    movw edge.bank, r3
    ret

; Refresh payback outside a held mode. payback clears the hold and waits at
; least once, and pay_owed waits only while refreshes are owed. Both return
; with the hold set and r1 = EDGE_RESUME.
payback:
    dcmd unhold
    waitt PAYBACK_WAIT

pay_owed:
    movr r1, dce.owed
    cmpi r1, 0
    br nz, payback

pay_done:
    dcmd hold
    li r1, EDGE_RESUME
    ret

; After a wait on the sweep and the refresh-owed event: r1 = 0, with the zero
; flag set, when the sweep has ended. Otherwise the sweep is asked to stop
; after its current point, and r1 is nonzero once it has paused. A sweep that
; ends before it can pause drops the request, so r1 is 0 again.
sweep_event:
    movr r1, seq.events
    andi r1, r1, EV_SWEEP
    xori r1, r1, EV_SWEEP
    br z, sweep_ended

sweep_pause:
    li r1, EDGE_PAUSE
    movw edge.control, r1
    waite sweep

sweep_paused:
    movr r1, edge.status
    andi r1, r1, EDGE_PAUSED
    ret

sweep_ended:
    ret

; Store the sweep's lane results at r3 + lane for the lanes in r8, and
; gather their found bits into r9. A lane outside the mask keeps its words.
lane_found:
    li r9, 0
    andi r2, r8, 0x01
    br z, lf_lane1

lf_put0:
    movr r1, edge.lane[0]
    rwr 0(r3), r1
    shri r1, r1, FOUND_BIT
    andi r1, r1, 0x01
    or r9, r9, r1

lf_lane1:
    andi r2, r8, 0x02
    br z, lf_lane2

lf_put1:
    movr r1, edge.lane[1]
    rwr 1(r3), r1
    shri r1, r1, FOUND_BIT - 1
    andi r1, r1, 0x02
    or r9, r9, r1

lf_lane2:
    andi r2, r8, 0x04
    br z, lf_lane3

lf_put2:
    movr r1, edge.lane[2]
    rwr 2(r3), r1
    shri r1, r1, FOUND_BIT - 2
    andi r1, r1, 0x04
    or r9, r9, r1

lf_lane3:
    andi r2, r8, 0x08
    br z, lf_lane4

lf_put3:
    movr r1, edge.lane[3]
    rwr 3(r3), r1
    shri r1, r1, FOUND_BIT - 3
    andi r1, r1, 0x08
    or r9, r9, r1

lf_lane4:
    andi r2, r8, 0x10
    br z, lf_done

lf_put4:
    movr r1, edge.lane[4]
    rwr 4(r3), r1
    shri r1, r1, FOUND_BIT - 4
    andi r1, r1, 0x10
    or r9, r9, r1

lf_done:
    ret

; The same for the per-lane Vref results
vref_found:
    li r9, 0
    andi r2, r8, 0x01
    br z, vf_lane1

vf_put0:
    movr r1, edge.vref_lane[0]
    rwr 0(r3), r1
    shri r1, r1, VREF_FOUND_BIT
    andi r1, r1, 0x01
    or r9, r9, r1

vf_lane1:
    andi r2, r8, 0x02
    br z, vf_lane2

vf_put1:
    movr r1, edge.vref_lane[1]
    rwr 1(r3), r1
    shri r1, r1, VREF_FOUND_BIT - 1
    andi r1, r1, 0x02
    or r9, r9, r1

vf_lane2:
    andi r2, r8, 0x04
    br z, vf_lane3

vf_put2:
    movr r1, edge.vref_lane[2]
    rwr 2(r3), r1
    shri r1, r1, VREF_FOUND_BIT - 2
    andi r1, r1, 0x04
    or r9, r9, r1

vf_lane3:
    andi r2, r8, 0x08
    br z, vf_lane4

vf_put3:
    movr r1, edge.vref_lane[3]
    rwr 3(r3), r1
    shri r1, r1, VREF_FOUND_BIT - 3
    andi r1, r1, 0x08
    or r9, r9, r1

vf_lane4:
    andi r2, r8, 0x10
    br z, vf_done

vf_put4:
    movr r1, edge.vref_lane[4]
    rwr 4(r3), r1
    shri r1, r1, VREF_FOUND_BIT - 4
    andi r1, r1, 0x10
    or r9, r9, r1

vf_done:
    ret

; Eye placement of one bit: r1 holds its edge word on entry, and on return
; r2 the center code and r1 the word with the code in [31:26], which is stored
; at r4. r4 then points at the next bit's word.
put_bit:
    shri r2, r1, 8
    add r2, r1, r2
    shri r2, r2, 1
    shli r3, r2, CODE_SHIFT
    or r1, r1, r3
    rwr 0(r4), r1
    addi r4, r4, 1
    ret

; r1 = the smallest Vref window of the lanes in r8 (WINDOW_MASK if none).
; A lane outside the mask has its window forced to WINDOW_MASK. Uses r1 to
; r3 and r9 only, because the write eye keeps its state in r4 to r7.
lane_min:
    li r2, WINDOW_MASK
    xori r3, r8, LANE_MASK_ALL
.rept LANE, 0, 5
    movr r1, edge.vref_lane[LANE]
    shri r1, r1, 8
    andi r1, r1, WINDOW_MASK
    shri r9, r3, LANE
    andi r9, r9, 1
    sub r9, r0, r9
    andi r9, r9, WINDOW_MASK
    or r1, r1, r9
    min r2, r2, r1
.endr
    mov r1, r2
    ret

; ---------------------------------------------------------------------------
; Write leveling (command 1)

; Leveling routine, inside a training window. r1 = 0 on success or the
; failure reason. DDR4 forbids refresh in write-leveling mode, so the hold
; is set before MR1.
rt_wl:
wl_enter:
    li r1, STEP_GRANTED << 8
    or r1, r1, r13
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
    call sweep_event

wl_paused:
    br nz, wl_payback

wl_results:
    li r1, STEP_SWEPT << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1

; Compare the found lanes with the mask as the edge unit took it
wl_check:
    movr r8, edge.lane_mask
    li r3, RES_WL
    call lane_found

wl_found:
    cmp r9, r8
    br nz, wl_notfound

; Each lane takes its tap, or its own code again when it is outside the mask
wl_apply0:
.rept LANE, 0, 5
    movr r1, edge.lane[LANE]
    andi r1, r1, TAP_MASK
    movr r3, phy.wr_dqs[lane LANE]
    xor r1, r1, r3
    shri r4, r8, LANE
    andi r4, r4, 1
    sub r4, r0, r4
    and r1, r1, r4
    xor r1, r1, r3
    movw phy.wr_dqs[lane LANE], r1
.endr

; The next checkpoint makes the new taps the recovery point
wl_commit:
    setc
    li r1, STEP_APPLIED << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1

wl_exit:
    movr r1, regs.param1
    mrs mr1, r1
    dcmd unhold
    li r1, 0
    ret

wl_notfound:
    movr r1, regs.param1
    mrs mr1, r1
    dcmd unhold
    li r1, WHY_NOTFOUND
    ret

; Refresh owed and the sweep paused: leave leveling mode for the payback,
; re-enter and resume
wl_payback:
    movr r2, regs.param1
    mrs mr1, r2
    call payback

wl_reenter:
    ori r2, r2, MR1_WL_ENABLE
    mrs mr1, r2
    movw edge.control, r1
    jmp wl_wait

; ---------------------------------------------------------------------------
; Read gate (command 2)

; Gate routine: sweep the gate over MPR reads and place each lane's gate the
; margin (r5) past its first passing tap. DDR4 forbids refresh in MPR mode,
; so the hold covers it.
rt_rg:
    call sweep_cfg

rg_margin:
    movr r5, regs.param13
    andi r5, r5, TAP_MASK
    br nz, rg_pay

rg_margin_default:
    li r5, GATE_MARGIN

; pay_owed leaves the hold set for the mode entry
rg_pay:
    call pay_owed

rg_enter:
    movw edge.gate_offset, r5
    movr r1, regs.param3
    ori r1, r1, MR3_MPR_ENABLE
    mrs mr3, r1
    sweep gate

rg_wait:
    waite sweep, refowed

rg_event:
    call sweep_event

rg_paused:
    br nz, rg_payback

rg_leave:
    movr r1, regs.param3
    mrs mr3, r1
    dcmd unhold
    li r3, RES_RG
    call lane_found

rg_check:
    li r1, STEP_SWEPT << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1
    cmp r9, r8
    br nz, rg_notfound

; Placed code = tap + margin, at most the last code; the result word gets it
; in [29:24]
rg_apply0:
    andi r1, r8, 0x01
    br z, rg_apply1

rg_set0:
    movr r2, edge.lane[0]
    andi r1, r2, TAP_MASK
    add r1, r1, r5
    mini r1, r1, TAP_MASK
    movw phy.rd_gate[lane 0], r1
    shli r1, r1, CODE_SHIFT
    or r2, r2, r1
    rwr RES_RG + 0(r0), r2

rg_apply1:
    andi r1, r8, 0x02
    br z, rg_apply2

rg_set1:
    movr r2, edge.lane[1]
    andi r1, r2, TAP_MASK
    add r1, r1, r5
    mini r1, r1, TAP_MASK
    movw phy.rd_gate[lane 1], r1
    shli r1, r1, CODE_SHIFT
    or r2, r2, r1
    rwr RES_RG + 1(r0), r2

rg_apply2:
    andi r1, r8, 0x04
    br z, rg_apply3

rg_set2:
    movr r2, edge.lane[2]
    andi r1, r2, TAP_MASK
    add r1, r1, r5
    mini r1, r1, TAP_MASK
    movw phy.rd_gate[lane 2], r1
    shli r1, r1, CODE_SHIFT
    or r2, r2, r1
    rwr RES_RG + 2(r0), r2

rg_apply3:
    andi r1, r8, 0x08
    br z, rg_apply4

rg_set3:
    movr r2, edge.lane[3]
    andi r1, r2, TAP_MASK
    add r1, r1, r5
    mini r1, r1, TAP_MASK
    movw phy.rd_gate[lane 3], r1
    shli r1, r1, CODE_SHIFT
    or r2, r2, r1
    rwr RES_RG + 3(r0), r2

rg_apply4:
    andi r1, r8, 0x10
    br z, rg_commit

rg_set4:
    movr r2, edge.lane[4]
    andi r1, r2, TAP_MASK
    add r1, r1, r5
    mini r1, r1, TAP_MASK
    movw phy.rd_gate[lane 4], r1
    shli r1, r1, CODE_SHIFT
    or r2, r2, r1
    rwr RES_RG + 4(r0), r2

rg_commit:
    setc
    li r1, STEP_APPLIED << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1
    li r1, EDGE_LOAD_LANE_OFFSETS
    movw edge.control, r1
    li r1, 0
    ret

rg_notfound:
    li r1, WHY_NOTFOUND
    ret

; The same payback around MPR mode
rg_payback:
    movr r2, regs.param3
    mrs mr3, r2
    call payback

rg_reenter:
    ori r2, r2, MR3_MPR_ENABLE
    mrs mr3, r2
    movw edge.control, r1
    jmp rg_wait

; ---------------------------------------------------------------------------
; Read eye with the PHY read Vref sweep (command 3)

; Read-eye routine. Each Vref step sets rd_vref of every lane to the step's
; code and sweeps the read eye over MPR reads, with the code as the Vref
; index, so the edge unit keeps per lane the code of the widest smallest
; window and the per-bit edges there. r5 is the code, r6 the step and r14
; the rd_vref codes found at entry, six bits per lane.
rt_re:
    call sweep_cfg

re_vref_cfg:
    movr r1, regs.param11
    andi r2, r1, VREF_FIELDS
    br nz, re_save

re_vref_default:
    li r1, RD_VREF_DEFAULT

re_save:
    andi r5, r1, TAP_MASK
    shri r6, r1, 8
    andi r6, r6, TAP_MASK
    movr r14, phy.rd_vref[lane 0]
    movr r1, phy.rd_vref[lane 1]
    shli r1, r1, 6
    or r14, r14, r1
    movr r1, phy.rd_vref[lane 2]
    shli r1, r1, 12
    or r14, r14, r1
    movr r1, phy.rd_vref[lane 3]
    shli r1, r1, 18
    or r14, r14, r1
    movr r1, phy.rd_vref[lane 4]
    shli r1, r1, 24
    or r14, r14, r1
    li r1, VREF_CLEAR
    movw edge.vref_index, r1
    loop lc0, VREF_STEPS

re_step:
    call pay_owed

re_enter:
    movw phy.rd_vref[all], r5
    ori r1, r5, VREF_KEEP
    movw edge.vref_index, r1
    movr r1, regs.param3
    ori r1, r1, MR3_MPR_ENABLE
    mrs mr3, r1
    sweep reye

re_wait:
    waite sweep, refowed

re_event:
    call sweep_event

re_paused:
    br nz, re_payback

re_leave:
    movr r1, regs.param3
    mrs mr3, r1
    dcmd unhold
    add r5, r5, r6
    andi r5, r5, TAP_MASK
    blc lc0, re_step

re_swept:
    li r3, RES_RE_LANE
    call vref_found

re_check:
    li r1, STEP_SWEPT << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1
    call re_restore

re_found:
    cmp r9, r8
    br nz, rg_notfound

; Per lane in the mask: the best Vref code and every read DQ at the center
; of its window there. Lanes outside the mask keep their entry codes.
re_lane0:
    andi r1, r8, 0x01
    br z, re_lane1

re_set0:
    movr r1, edge.vref_lane[0]
    movw phy.rd_vref[lane 0], r1
    li r4, RES_RE_BIT
.rept BIT, 0, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.rd_dq[bit BIT], r2
.endr

re_lane1:
    andi r1, r8, 0x02
    br z, re_lane2

re_set1:
    movr r1, edge.vref_lane[1]
    movw phy.rd_vref[lane 1], r1
    li r4, RES_RE_BIT + 8
.rept BIT, 8, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.rd_dq[bit BIT], r2
.endr

re_lane2:
    andi r1, r8, 0x04
    br z, re_lane3

re_set2:
    movr r1, edge.vref_lane[2]
    movw phy.rd_vref[lane 2], r1
    li r4, RES_RE_BIT + 16
.rept BIT, 16, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.rd_dq[bit BIT], r2
.endr

re_lane3:
    andi r1, r8, 0x08
    br z, re_lane4

re_set3:
    movr r1, edge.vref_lane[3]
    movw phy.rd_vref[lane 3], r1
    li r4, RES_RE_BIT + 24
.rept BIT, 24, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.rd_dq[bit BIT], r2
.endr

re_lane4:
    andi r1, r8, 0x10
    br z, re_commit

re_set4:
    movr r1, edge.vref_lane[4]
    movw phy.rd_vref[lane 4], r1
    li r4, RES_RE_BIT + 32
.rept BIT, 32, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.rd_dq[bit BIT], r2
.endr

; Every bit of the mask takes half its window as its tracking probe offset
re_commit:
    setc
    li r1, STEP_APPLIED << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1
    li r1, EDGE_LOAD_BIT_OFFSETS
    movw edge.control, r1
    li r1, 0
    ret

re_payback:
    movr r2, regs.param3
    mrs mr3, r2
    call payback

re_reenter:
    ori r2, r2, MR3_MPR_ENABLE
    mrs mr3, r2
    movw edge.control, r1
    jmp re_wait

; Put back the entry rd_vref codes, so that a lane outside the mask, or every
; lane after a failure, leaves with live equal to committed
re_restore:
    movw phy.rd_vref[lane 0], r14
    shri r1, r14, 6
    movw phy.rd_vref[lane 1], r1
    shri r1, r14, 12
    movw phy.rd_vref[lane 2], r1
    shri r1, r14, 18
    movw phy.rd_vref[lane 3], r1
    shri r1, r14, 24
    movw phy.rd_vref[lane 4], r1
    ret

; ---------------------------------------------------------------------------
; Write eye with the DRAM VrefDQ sweep (command 4)

; Write-eye routine. All lanes share the rank's one MR6, so each VrefDQ step
; clears the Vref results and the edge unit's per-lane minimum then scores
; that step alone. The widest smallest window over the lanes wins, the first
; of equal ones, and one more sweep at the winner gives the per-bit edges.
; r5 is the VrefDQ value, r6 the step, r7 MR6 without its value field,
; r4 the step index, r14 the best window and r15 its value. DDR4 forbids
; refresh in VrefDQ training mode, so the hold covers it.
rt_we:
    call sweep_cfg

we_setup:
    movr r1, regs.param10
    andi r1, r1, BANK_MASK
    movw edge.bank, r1
    movr r1, regs.param12
    shri r2, r1, WR_PRBS15_SHIFT
    andi r2, r2, 1
    addi r2, r2, PAT_PRBS7
    movw pat.mode, r2
    movr r2, regs.param6
    andi r7, r2, MR6_KEEP_MASK
    shri r2, r1, WR_RANGE_SHIFT
    andi r2, r2, 1
    shli r2, r2, MR6_RANGE_SHIFT
    or r7, r7, r2
    andi r2, r1, VREF_FIELDS
    br nz, we_vref_cfg

we_vref_default:
    li r1, WR_VREF_DEFAULT

we_vref_cfg:
    andi r5, r1, TAP_MASK
    shri r6, r1, 8
    andi r6, r6, TAP_MASK
    li r14, 0
    mov r15, r5
    li r4, 0
    loop lc0, VREF_STEPS + 1

we_step:
    call pay_owed

we_enter:
    li r1, VREF_CLEAR
    movw edge.vref_index, r1
    ori r1, r5, VREF_KEEP
    movw edge.vref_index, r1
    or r1, r7, r5
    ori r1, r1, MR6_TRAIN_ENABLE
    mrs mr6, r1
    sweep weye

we_wait:
    waite sweep, refowed

we_event:
    call sweep_event

we_paused:
    br nz, we_payback

; Leave training mode at the step's own value
we_leave:
    or r1, r7, r5
    mrs mr6, r1
    dcmd unhold
    call lane_min

; Scan word per step: [5:0] VrefDQ value, [14:8] smallest window
we_score:
    shli r2, r1, 8
    or r2, r2, r5
    rwr RES_WE_SCAN(r4), r2
    addi r4, r4, 1
    cmp r14, r1
    br ge, we_next

we_better:
    mov r14, r1
    mov r15, r5

; The seventeenth pass repeats the best value, so that its per-bit edges are
; the ones left in the edge unit
we_next:
    add r5, r5, r6
    andi r5, r5, TAP_MASK
    movr r1, seq.loop[0]
    cmpi r1, 2
    br nz, we_loop

we_last:
    mov r5, r15

we_loop:
    blc lc0, we_step

we_pick:
    li r3, RES_WE_LANE
    call vref_found

; Summary: [5:0] VrefDQ value, [14:8] smallest window, [20:16] lanes that
; found a window, and the MR6 value the DRAM now holds
we_check:
    shli r1, r14, 8
    or r1, r1, r15
    shli r2, r9, 16
    or r1, r1, r2
    rwr RES_WE_VREF(r0), r1
    or r1, r7, r15
    rwr RES_WE_MR6(r0), r1
    li r1, STEP_SWEPT << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1
    cmpi r14, 0
    br z, we_notfound

we_found:
    cmp r9, r8
    br nz, we_notfound

; Per lane in the mask: every write DQ at the center of its window
we_lane0:
    andi r1, r8, 0x01
    br z, we_lane1

we_set0:
    li r4, RES_WE_BIT
.rept BIT, 0, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.wr_dq[bit BIT], r2
.endr

we_lane1:
    andi r1, r8, 0x02
    br z, we_lane2

we_set1:
    li r4, RES_WE_BIT + 8
.rept BIT, 8, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.wr_dq[bit BIT], r2
.endr

we_lane2:
    andi r1, r8, 0x04
    br z, we_lane3

we_set2:
    li r4, RES_WE_BIT + 16
.rept BIT, 16, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.wr_dq[bit BIT], r2
.endr

we_lane3:
    andi r1, r8, 0x08
    br z, we_lane4

we_set3:
    li r4, RES_WE_BIT + 24
.rept BIT, 24, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.wr_dq[bit BIT], r2
.endr

we_lane4:
    andi r1, r8, 0x10
    br z, we_commit

we_set4:
    li r4, RES_WE_BIT + 32
.rept BIT, 32, 8
    movr r1, edge.vref_bit[BIT]
    call put_bit
    movw phy.wr_dq[bit BIT], r2
.endr

; Back to the MPR compare and location that tracking expects
we_commit:
    setc
    li r1, STEP_APPLIED << 8
    or r1, r1, r13
    rwr RES_PROGRESS(r0), r1
    movw pat.mode, r0
    li r1, MPR_LOCATION
    movw edge.bank, r1
    li r1, 0
    ret

; No VrefDQ value opened every masked lane: the DRAM goes back to PARAM6
we_notfound:
    movr r1, regs.param6
    mrs mr6, r1
    movw pat.mode, r0
    li r1, WHY_NOTFOUND
    ret

; Leave VrefDQ training at the step's value, as at the end of a sweep, and
; enter it again at the same value
we_payback:
    or r2, r7, r5
    mrs mr6, r2
    call payback

we_reenter:
    ori r2, r2, MR6_TRAIN_ENABLE
    mrs mr6, r2
    movw edge.control, r1
    jmp we_wait

; ---------------------------------------------------------------------------
; Training jobs. Every training command runs a range of stages of one
; sequence (leveling, gate, read eye, write eye) in one training window:
; r13 holds the job code in [7:0], the first stage to run in [23:16] and
; the stage to stop at in [31:24]. Each completed stage is recorded in the
; progress word, committed with the settings of the routine, and a retry
; of full training resumes at the recorded stage.

job_wl:
    li r12, JOB_WL
    li r13, JOB_WL
    lih r13, STAGE_WL | (STAGE_RG << 8)
    jmp job_stages

job_rg:
    li r12, JOB_RG
    li r13, JOB_RG
    lih r13, STAGE_RG | (STAGE_RE << 8)
    jmp job_stages

job_re:
    li r12, JOB_RE
    li r13, JOB_RE
    lih r13, STAGE_RE | (STAGE_WE << 8)
    jmp job_stages

job_we:
    li r12, JOB_WE
    li r13, JOB_WE
    lih r13, STAGE_WE | (STAGE_DONE << 8)
    jmp job_stages

; r13 holds the stage to resume at, from the idle loop or the recovery
job_full:
    li r12, JOB_FULL
    ori r1, r13, STAGE_DONE << 8
    shli r1, r1, STAGE_SHIFT
    li r13, JOB_FULL
    or r13, r13, r1

job_stages:
    call job_open

stage_opened:
    cmpi r1, 0
    br nz, job_fail

stage_next:
    shri r1, r13, STAGE_SHIFT
    andi r1, r1, 0xFF
    shri r2, r13, 24
    cmp r1, r2
    br ge, job_done_release

stage_pick:
    cmpi r1, STAGE_RG
    br lt, stage_wl

stage_pick_rg:
    cmpi r1, STAGE_RE
    br lt, stage_rg

stage_pick_re:
    cmpi r1, STAGE_WE
    br lt, stage_re

stage_we:
    call rt_we

stage_we_ret:
    jmp stage_check

stage_wl:
    call rt_wl

stage_wl_ret:
    jmp stage_check

stage_rg:
    call rt_rg

stage_rg_ret:
    jmp stage_check

stage_re:
    call rt_re

stage_check:
    cmpi r1, 0
    br nz, job_fail_release

; Next stage, and a record of it
stage_advance:
    li r2, 0
    lih r2, 1
    add r13, r13, r2
    rwr RES_PROGRESS(r0), r13
    jmp stage_next

; ---------------------------------------------------------------------------
; Apply firmware settings (command 7) in an update window. PARAM11 + l holds
; lane l: [5:0] write DQS, [13:8] read gate, [21:16] read Vref, [31] apply.

job_apply:
    li r12, JOB_APPLY
    li r13, JOB_APPLY
    stat status, ST_RUNNING | JOB_APPLY
    li r1, STEP_START << 8 | JOB_APPLY
    rwr RES_PROGRESS(r0), r1
    wreq update, GRANT_BOUND

apply_granted:
    li r1, WHY_NOGRANT
    br nogrant, job_fail

apply_lane0:
    movr r1, regs.param11
    shri r2, r1, APPLY_VALID_SHIFT
    br z, apply_lane1

apply_set0:
    movw phy.wr_dqs[lane 0], r1
    shri r1, r1, 8
    movw phy.rd_gate[lane 0], r1
    shri r1, r1, 8
    movw phy.rd_vref[lane 0], r1

apply_lane1:
    movr r1, regs.param12
    shri r2, r1, APPLY_VALID_SHIFT
    br z, apply_lane2

apply_set1:
    movw phy.wr_dqs[lane 1], r1
    shri r1, r1, 8
    movw phy.rd_gate[lane 1], r1
    shri r1, r1, 8
    movw phy.rd_vref[lane 1], r1

apply_lane2:
    movr r1, regs.param13
    shri r2, r1, APPLY_VALID_SHIFT
    br z, apply_lane3

apply_set2:
    movw phy.wr_dqs[lane 2], r1
    shri r1, r1, 8
    movw phy.rd_gate[lane 2], r1
    shri r1, r1, 8
    movw phy.rd_vref[lane 2], r1

apply_lane3:
    movr r1, regs.param14
    shri r2, r1, APPLY_VALID_SHIFT
    br z, apply_lane4

apply_set3:
    movw phy.wr_dqs[lane 3], r1
    shri r1, r1, 8
    movw phy.rd_gate[lane 3], r1
    shri r1, r1, 8
    movw phy.rd_vref[lane 3], r1

apply_lane4:
    movr r1, regs.param15
    shri r2, r1, APPLY_VALID_SHIFT
    br z, apply_commit

apply_set4:
    movw phy.wr_dqs[lane 4], r1
    shri r1, r1, 8
    movw phy.rd_gate[lane 4], r1
    shri r1, r1, 8
    movw phy.rd_vref[lane 4], r1

apply_commit:
    setc
    li r1, STEP_APPLIED << 8 | JOB_APPLY
    rwr RES_PROGRESS(r0), r1
    jmp job_done_release

; ---------------------------------------------------------------------------
; Tracking pass on an interval tick. The grant bound is TRACK_CFG[31:16];
; a withheld grant skips the interval, which the engine counts. Tracking
; reads only the MPR, and everything that can be set up before the grant
; is, to keep the window short. The edge unit writes the MR3 entry and exit
; around its probes itself.

job_track:
    movr r1, regs.param7
    movw edge.lane_mask, r1
    li r1, MPR_PATTERN
    movw pat.mpr_pattern, r1
    li r1, MPR_LOCATION
    movw edge.bank, r1
    movr r3, regs.param3
    movw edge.mpr_exit, r3
    li r4, EDGE_MPR_ON | MR3_MPR_ENABLE
    or r4, r4, r3
    movw edge.mpr_entry, r4
    movr r2, regs.track_cfg
    shri r2, r2, 16
    wreq tracking, r2

trk_granted:
    br nogrant, trk_done

trk_enter:
    track
    waite sweep

; The wait only gives the checkpoint that commits the move, two cycles after
; SETC, so the queued release is not held up by a jump and a block header
trk_exit:
    setc
    wrel
    waitt 1

trk_done:
    rwr RES_PROGRESS(r0), r0
    jmp idle_return
