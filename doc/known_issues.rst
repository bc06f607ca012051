Known issues
============

Each line is a missing feature, a failing test, a missed target or a weakness
that is known, with its reason.

Features not built yet
----------------------

* Layout is not yet run.

Control-flow checking
---------------------

* Of 6,025 PC, stack and word upsets that alter control flow in
  ``fault_campaign``, 99.9% are detected within ``CFC_TIMEOUT``, which meets
  the 95% target, but three PC upsets are detected late (83 to 410 cycles)
  and six are missed. In most of
  them the PC lands on a word of another block at the same body position.
  A wrong CALL is caught only after the subroutine returns, and a wrong WAITE
  for an event that never comes hangs the sequencer undetected because the
  timer holds while waiting.
* A RET of another block at the right body position, a jump or return within
  one entry class and a call onto the recovery vector pass every check. The
  microcode document names the class limit, the other two are not named
  there.
* The fault campaign injects no upsets into overlay code, redirects, loop
  counters, flags, registers or the wait timer.

Coverage
--------

* ``make coverage`` fails because four cover properties are never hit in the
  unit tests: ``AbortMidTrack_C``, ``MoveDown_C``, ``Full_C`` of the
  descriptor queue and ``EventInClearCycle``. The top-level tests are not yet
  part of the coverage run.
* The ctx and seq unit testbenches fail under Verilator when flops start at
  random values, because their reset is low from the declaration and gives no
  falling edge at time zero. The coverage runs start flops at zero.

Edge unit and pattern and compare
---------------------------------

* A lane that is masked when a leveling or gate sweep starts and unmasked
  while it runs is not cleared by that sweep, so its result can carry the
  transition state of an earlier sweep. The unit test covers this case only
  right after reset, where that state is the reset value.
* The unit test never sends a descriptor in the cycle the descriptor queue
  times out, so the head copy of the queue is not exercised for that case.
  ``HeadCopy_A`` checks the copy against the entry array in every other case.

Timing
------

* ``make synth`` checks hold on an ideal clock without wires, and reset
  recovery and removal are not timed before placement.

Training and tracking
---------------------

* ``top_train_full``, ``top_train_full_ecc_off`` and ``top_train_write_eye``
  fail: the write eye writes all 16 bursts of a point to column 0 of
  ``TRAIN_ROW`` and reads that column back 16 times. A DRAM returns the last
  burst to every read, so no lane finds a write window and the job ends with
  reason 2. With one burst per point it trains, which is why the drift test
  and ``top_train_write_eye_corner`` run with one burst.
* ``top_track_drift`` misses both drift targets at capture latency 24 and
  ``SETTLE`` 8: every tracking window lasts 204 or 205 cycles against 200, and
  a read DQ code trails the truth by 3 taps right after a drift step against
  2. The read DQ probe offset is taken from the smallest window over all
  lanes, so a lane with a wider eye trails by two taps before its probes fail.
* At the reset values of ``TRACK_INTERVAL`` (40,000) and
  ``TRACK_HYSTERESIS`` (2) tracking cannot follow a drift of one tap per
  40,000 cycles. The drift test programs an interval of 10,000.
* Because the drift test trains with one burst per point, its sweeps are
  shorter than ``T_REFI``, and refresh in the held modes is checked only in
  the failing 16-burst runs.

Top-level tests
---------------

* ``top_reset_each`` (and its copies in the other builds) fails: when
  ``rst_ni`` falls inside a training or tracking window, the codes at the PHY
  still differ from the committed ones on the third rising edge, and
  ``dfi_phymstr_req_o`` is still high on the fourth. The codes are restored
  and the request falls in the same cycle, after the fourth edge, where the
  Resets section has the restore after the second edge and the block in
  reset after the third, one cycle apart. Outside a window the block reset
  passes, and ``top_reset_phy`` and ``top_reset_both`` pass.
* ``top_wl_lane_words`` fails: every training job writes the result words of
  all five lanes, so a lane outside the mask, or lane 4 of a build without
  ECC, gets its words overwritten (with 0) where the microcode document says
  they keep their old values. ``top_wl_basic_ecc_off`` runs the same check
  with ``+TLM_WAIVE_LANE_WORDS``, which reports these words as notes.
* ``top_meet_track_during_job`` fails in most seeds: with tracking enabled, a
  tracking tick that falls during a leveling job is taken at the idle wait
  right after the job, while the job's window is still being released. The
  ``WREQ`` of the tracking job then raises a WINDOW error (class 8, PC of the
  ``WREQ`` in ``job_track``), and the tick is lost. Where the release has
  already ended at that idle wait, the tracking request follows at once and
  the test passes.
* ``top_abort_restore`` fails with seeds 5 to 7, so its lines in the builds
  without the overlay or the ECC lane are known issues. The PHY model reports
  a code change while a burst waits for its capture, which is the restore
  after a detected error that the PHY training port section allows. The
  model does not yet exempt that restore.
* The top-level testbench compiles under Verilator, where ``apb_map``,
  ``wl_basic``, ``patch_wl_mid``, ``patch_reject``, the reset tests with
  ``+RESET_KIND=phy`` and ``both``, ``dfi_violation``, the ``meet_`` tests and
  ``irq_causes`` pass. ``reset_each`` and ``meet_track_during_job`` stop there
  at the first error of the cases above.
