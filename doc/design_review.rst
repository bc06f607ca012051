Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan added the cases R1 to R5, the cases R6 to
R8 and R13 to R16 came from the top-level tests, R9 from the known
issues and R17 from the fault campaign, and each changed the design as stated. R10 corrected a test, and R11
and R12 came with the rules for bounded waits and block ends.
Each row gives the failing case, its severity, the fix that went into the
design, and the test or run that covers it. A test that does not exist yet is
listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A guarded loop needs two adjusting words in the block before it under
       the single-predecessor rule of the reference method, so a clean run
       with the guard taken raises a signature error.
     - High
     - The assembler solves adjusting words per class of joined exit and
       entry sides and checks every edge before it emits anything.
     - ``ucode/tests`` (guarded, nested and multi-exit loops, calls);
       ``fault_clean`` (1,000 clean runs of ROM jobs and random programs)
   * - 2
     - The refresh timer fires during write leveling, MPR reads or VrefDQ
       training, where DDR4 forbids refresh.
     - High
     - A refresh hold set by the microcode, up to eight owed refreshes, a
       refresh-owed event, payback outside the mode, and an error on the ninth.
     - ``dce_unit`` (hold, owed, payback, ninth); ``top_wl_refresh_owed``,
       ``top_refresh_hold_overrun``, ``top_train_full``; the rank model flags
       REF in a forbidden mode in every top-level test
   * - 3
     - A bank swap while the idle wait has already decoded the next SIGD:
       the flushed SIGD is decoded again and the checker reports header words
       out of order.
     - High
     - Words reach the checker only as they leave decode for execute, so
       flushed words never change its state.
     - ``seq_unit`` (swap flush); ``top_swap_back_to_back``, ``top_swap_mid_call``
   * - 4
     - Results, DONE and an interrupt are written and the job jumps on, so
       firmware reads results before they drain; or a release followed by a
       wait never commits.
     - Medium
     - A waiting instruction's block checkpoints before the wait. Status and
       interrupt-cause words go through the write buffer behind the results.
     - ``ctx_unit`` (ordering of drained entries); ``top_results_at_irq``,
       ``top_release_then_wait``
   * - 5
     - Firmware writes the shadow bank while a verified patch is pending, so
       unverified words become active at the swap.
     - Medium
     - Shadow writes are refused from ACTIVATE until the swap or a cancel.
       PENDING is reported on its own.
     - ``patch_unit`` (writes during verify, pending and the swap cycle);
       ``top_patch_reject``, ``top_swap_shadow_locked``
   * - 6
     - The controller's first command after a release lands inside tRFC,
       tMOD, tRP or SETTLE of the block's last command.
     - High
     - The release waits for every timing that gates the controller's next
       command and for SETTLE since the last setting change.
     - ``dce_unit``; ``top_release_order``; the controller model checks its
       first command after every release in every top-level test
   * - 7
     - A persistent fault reaches the error limit inside a tracking window in
       MPR mode and the sequencer halts holding the bus without refresh.
     - High
     - Recovery restores the modes and releases before halting. If that exit
       faults, the engine keeps refreshing unless the hold is set.
     - ``top_track_err_limit``
   * - 8
     - An overlay block with a wrong adjusting word jumps back into the ROM,
       the signature error fires with the PC in the ROM, and no fallback
       happens.
     - High
     - A sticky bit records that the job fetched from the overlay, and any
       control-flow fault while it is set causes a fallback.
     - ``cfc_unit`` (sticky bit); ``patch_unit`` (fallback);
       ``top_patch_bad_exit``
   * - 9
     - A block reset while the controller serves I/O resets every delay and
       Vref code and corrupts live traffic.
     - Medium
     - The PHY settings reset only on ``phy_rst_ni``.
     - ``ctx_unit`` (each reset alone); ``top_reset_each`` in every build
   * - 10
     - A patch redirects the idle wait into the overlay, so the PC is never in
       the ROM at a wait and no later patch can be swapped in.
     - Medium
     - The vectors, the recovery routine and the idle loop lie in a protected
       ROM range, and the patch manager rejects entries inside it.
     - ``patch_unit`` (protected range rejection); ``top_patch_protected``
   * - 11
     - Tracking moves only read delays, so drift on the write path would pass
       two taps after about 60,000 cycles.
     - Medium
     - The modeled drift is each lane's read DQS timing, which moves the gate
       and read DQ centers. The write path is static in the rank model.
     - ``top_track_drift``
   * - 12
     - A return address flipped during a long sweep wait is caught only at
       the return, far beyond a timeout bound counted from the upset.
     - Medium
     - Detection latency is counted from the first divergent fetch.
     - ``fault_campaign`` (upsets during waits and stalls, latency from the
       divergence)
   * - 13
     - Each tracking probe waits for its captures and SETTLE, so a window
       passes 200 cycles when the capture latency exceeds 31 cycles.
     - Medium
     - The capture latency is limited to 24 cycles and SETTLE to 8.
     - ``top_track_drift`` at capture latency 24 and SETTLE 8
   * - R1
     - A retraining job writes a trial Vref and waits; the wait's checkpoint
       commits the trial Vref, and an abort or error then hands it to live
       traffic. A tracking probe has the same hole.
     - High
     - PHY settings are committed only at the first checkpoint after a
       ``SETC`` instruction. Other checkpoints commit results and status
       only. A window is released only when live equals committed.
     - ``ctx_unit`` (arm and commit); ``top_abort_restore``
   * - R2
     - A pending release strands a queued MR6 write and owed refreshes when
       it waits only for timings, or deadlocks when it waits for an empty
       queue.
     - High
     - The release is a queued command, ordered behind every earlier command
       and every owed refresh.
     - ``dce_unit`` (release ordering case); ``top_release_order``
   * - R3
     - Sixteen result writes and one status write in a block fill the write
       buffer with uncommitted entries, and the sequencer stalls with no
       timeout.
     - High
     - Every buffer entry of a block counts against the limit of 16. The
       sequencer does not issue a seventeenth and the checker raises WINDOW.
       The assembler checks the same limit.
     - ``cfc_unit`` (17 writes); ``seq_unit``; ``top_wb_overflow``
   * - R4
     - A block reset inside a tracking window leaves probe delays at the PHY
       and the first checkpoint after reset commits them.
     - High
     - The block reset isolates the settings and restores live from
       committed one cycle before the block enters reset, and the commit arm
       is cleared by reset.
     - ``ctx_unit`` (block reset in mid-traffic); ``top_reset_in_track``,
       ``top_reset_each``
   * - R5
     - The asynchronous assertion of the block reset collapses the write,
       commit and restore controls of the settings mid-cycle and corrupts a
       code.
     - High
     - The block reset is asserted synchronously, after a synchronizer on
       the PHY reset domain, with the settings isolated one cycle earlier.
     - ``ctx_unit`` (block reset through the reset control);
       ``top_reset_each``
   * - R6
     - A tracking interval fires during a job. At the idle wait the tracking
       job requests its window while the job's release is still queued, and
       the request either raises a WINDOW error or runs out its grant bound.
     - Medium
     - A request made while a granted window's release is queued waits for
       that window to end, and its grant bound counts from then.
     - ``top_meet_track_during_job``
   * - R7
     - With a short refresh interval a leveling sweep overruns the owed
       refreshes, because a sweep cannot stop at a point boundary while the
       microcode leaves the held mode to pay them back.
     - High
     - The edge unit pauses at a point boundary and resumes on request, and
       every sweep wait in the microcode pays back owed refreshes outside the
       held mode.
     - ``patedge_unit`` (pause and resume); ``top_wl_refresh_owed``
   * - R8
     - The controller's type outputs of the PHY-master handshake changed
       while its request was low, when an update window was requested.
     - Low
     - The type is registered and changes only as a PHY-master request
       rises.
     - Assertion ``TypeStableWhileLow``; the port checks of every top-level
       test
   * - R9
     - A setting write accepted in the cycle of a window release reaches the
       controller with no settling time. Holding setting writes while a
       release is queued instead deadlocks the microcode when the write sits
       ahead of the checkpoint that the release waits for.
     - High
     - The settings are frozen from the push of ``WREL`` until the release
       pops. The context guard refuses a microcode write in that span with a
       WINDOW error, so the sequencer never stalls on it, and holds an edge
       write until the window has ended. SETTLE counts from every code
       change, the restore after an error included.
     - ``dce_unit`` and ``ctx_unit`` (a write in each cycle from two before
       to two after the release); assertions ``ReleaseSettled``,
       ``NoChangeAtRelease`` and ``LiveHeldOutsideWindow``; the ``dce_rel``
       proof; ``top_release_setting_race_m2`` to ``_p3`` (writes two and
       one words ahead of the WREL, one to three behind it, in an update and
       a training window); assertion ``SettledBeforeRelease`` of the
       testbench in every top-level test
   * - R10
     - ``top_swap_back_to_back_track`` expected no window request and the
       DRAM out of MPR mode right after each job. A tracking tick that comes
       during a job stays pending and is taken at the next idle wait, and its
       request waits for the job's release (R6), so a tracking window
       legitimately follows the job. The test was wrong, not the design.
     - Low
     - With tracking on, the end-of-job checks wait until 64 quiet cycles
       have passed, accepting only a tracking request meanwhile.
     - ``top_swap_back_to_back_track`` (five seeds run)
   * - R11
     - A WAITE for an event that never comes hangs the sequencer, because
       the timeout counter holds while a wait waits.
     - High
     - Every WAITE but the idle loop's is bounded by ``WAIT_LIMIT`` and
       raises TIMEOUT at its PC. An idle wait outside the protected range is
       ILLEGAL.
     - ``top_wait_bound`` (the sweep waits of commands 1 to 4, the tracking
       pass, a limit kept small, idle waits at a limit of 1);
       ``top_idle_wait_overlay``
   * - R12
     - A CALL of another block at the same body position passes the body
       count, and the error shows only after the subroutine returns.
     - Medium
     - Block-ending words carry the low byte of their block's S, checked
       against Sreg as the word leaves decode.
     - ``top_block_end_tag``
   * - R13
     - Firmware's lane mask is written while a leveling or gate sweep runs.
       The lane that joins is swept from that point on, takes trial codes,
       and its result carries the transition state of an earlier sweep.
     - Medium
     - The edge unit takes the lane mask at the start of a sweep or
       tracking pass and keeps it to the end. A new mask applies from the
       next sweep.
     - ``patedge_unit`` (mask written mid-sweep); ``top_sweep_lane_join``,
       ``top_sweep_lane_join_gate`` (the lane joins at the start and half
       way)
   * - R14
     - Every training job writes the result words of all five lanes, so a
       lane outside the mask, or lane 4 of a build without ECC, loses its
       words (they become 0 or a stale result of the edge unit).
     - Medium
     - The microcode writes the lane and bit words of the lanes in the mask
       only, the mask being the one the edge unit took for the sweep.
     - ``top_wl_lane_words``, ``top_train_jobs_masked``,
       ``top_train_jobs_masked_noecc``, ``top_train_full_ecc_off``; the
       reference model checks the words of every lane outside the mask
       after each training job it follows
   * - R15
     - A command written in the cycle the tracking tick fires ends the same
       idle wait. The command runs and the tick is dropped, so that
       interval has no tracking pass.
     - Medium
     - A WAITE takes the lowest-numbered pending event of its mask and
       leaves the others pending, so the command runs first and the pass
       follows at the next idle wait.
     - ``top_meet_track_with_cmd``; ``top_track_tick_with_cmd``
       (the command at every offset from 0 to 100 cycles ahead of the
       tracking request)
   * - R16
     - At the reset values of ``TRACK_INTERVAL`` and ``TRACK_HYSTERESIS``
       tracking cannot follow a drift of one tap per 40,000 cycles. The read
       DQ and gate codes fall 7 and 6 taps behind the truth.
     - High
     - ``TRACK_INTERVAL`` resets to 5,000, so a delay one tap behind moves
       within two passes, at most 20,000 cycles even when every second
       interval is skipped.
     - ``top_track_drift``, ``top_track_drift_grant_held``,
       ``top_track_drift_grant_skipped`` at the reset values, capture latency
       24 and SETTLE 8
   * - R17
     - The idle wait takes a command, and an error comes before the job has
       committed its first progress record. The recovery routine finds no
       record and goes back to the idle wait, so the command is dropped and
       firmware is left with no status for it.
     - High
     - The recovery routine reports job 0 as failed with reason 4, with no
       job end, so firmware writes the command again and the consecutive
       error count goes on. A tracking pass marks the record with job 0 and
       step 5, so an error in a pass is not reported.
     - ``top_cmd_before_record``, ``top_cmd_before_record_noecc`` (a WINDOW
       error, an undefined word and a wrong tag in the patched entry of
       command 1, a capture with no command outstanding, one error in a
       tracking pass, and the halt that the count reaches after them);
       ``fault_campaign``; ``top_track_tick_error``
   * - R18
     - A capture error is detected in the cycle in which the WREQ of a
       tracking pass leaves execute. The request is taken although the error
       flushes the pass, is granted after recovery has gone back to the idle
       wait, and the block holds the bus with no refresh until the next tick.
     - High
     - The command engine drops a window request that arrives in the cycle
       of an error, and ``ErrorStartsNoRequest`` asserts it. The tracking
       pass's record mark is written on the way into the pass, so it is
       committed as the pass begins.
     - ``top_track_tick_error``, ``top_track_tick_error_seed2`` (a stray
       capture at every offset from 4 to 48 cycles ahead of the tracking
       request); the ``dce_win`` proof of ``make formal``
