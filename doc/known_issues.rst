Known issues
============

Each line is a missing feature, a failing test, a missed target, a check that
is not run, or a weakness that is known, with its reason.

Checks not run
--------------

* ``make pnr`` (layout, routing, DRC, timing at both corners after routing),
  the equivalence check of the netlists, and the gate-level run of a
  top-level test from X are not written yet. ``syn/config.mk`` and
  ``syn/cpt_top.sdc`` are ready for the layout, and only a floorplan was
  tried.
* ``make coverage`` was measured only on four cores (``COVERAGE_JOBS=4``),
  where a build from a clean tree took 8 minutes 19 seconds. Its time on the eight cores
  of CI is not measured. The census counts the default build only, so generate
  branches of the reduced builds count only where a test builds them.
* The random start of ``make test`` runs the RTL in two states, so its
  ``$isunknown`` checks and ``_KNOWN`` assertions cannot fail there. Only the
  four-state runs of ``make mutants`` still check them. The simulator marks
  its two-state mode as a trial.
* A block reset or PHY reset made by a flop that starts at 0 acts only at the
  first clock edge, so the testbenches judge nothing at that edge (models,
  assertions and the ctx checks). A fault that shows only at the first edge
  after power-on is not seen.
* ``make synth`` checks hold on an ideal clock without wires, and reset
  recovery and removal are not timed before placement. The RAM macro's
  library has one corner, which is used for both.

Control-flow checking
---------------------

* Of 6,025 PC, stack and word upsets that alter control flow in
  ``fault_campaign``, 99.9% are detected within ``CFC_TIMEOUT``, which meets
  the 95% target, but three PC upsets are detected late (83 to 410 cycles)
  and six are missed. In most of them the PC lands on a word of another block
  at the same body position. A wrong CALL is caught only after the
  subroutine returns, and a wrong WAITE for an event that never comes hangs
  the sequencer undetected because the timer holds while waiting.
* A RET of another block at the right body position, a jump or return within
  one entry class and a call onto the recovery vector pass every check. The
  microcode document names the class limit, the other two are not named
  there.
* The fault campaign injects no upsets into overlay code, redirects, loop
  counters, flags, registers or the wait timer, and runs one seed.

Top-level tests
---------------

* ``top_wl_lane_words`` fails: every training job writes the result words of
  all five lanes, so a lane outside the mask, or lane 4 of a build without
  ECC, gets its words overwritten (with 0) where the microcode document says
  they keep their old values. ``top_wl_basic_ecc_off`` runs the same check
  with ``+TLM_WAIVE_LANE_WORDS``, which reports these words as notes.
* ``top_swap_back_to_back_track`` fails: with tracking enabled, the test
  expects no window request and the DRAM out of MPR mode right after each
  job, but the tracking pass that was pending during the job is now taken at
  the idle wait that follows it, so its window is open when the test looks.
  The test's expectation predates the rule that a request waits for a queued
  release.
* At the reset values of ``TRACK_INTERVAL`` (40,000) and
  ``TRACK_HYSTERESIS`` (2) tracking cannot follow a drift of one tap per
  40,000 cycles. ``top_track_drift`` programs an interval of 10,000 and says
  so.
* The PHY model reports any code change while a burst waits for its capture,
  including the restore after a detected error that the specification
  allows. Tests that provoke an error in a group (``top_abort_restore``,
  ``top_refresh_hold_overrun``) switch that report off around the error.

Design
------

* A setting write accepted in the very cycle of a window release reaches the
  controller with no settling time. Holding setting writes while a release is
  at the head of the command queue would close this, but risks a deadlock
  with a write queued behind it, and is not done.
* A lane that is masked when a leveling or gate sweep starts and unmasked
  while it runs is not cleared by that sweep, so its result can carry the
  transition state of an earlier sweep.
* A tracking tick and a command that end the same idle wait run the command,
  and that tick is lost until the next interval.
* The ROM holds 2,035 of its 2,048 words, so a larger ROM routine must come
  from the patch overlay.
* The unit test never sends a descriptor in the cycle the descriptor queue
  times out, so the head copy of the queue is not exercised for that case.
  ``HeadCopy_A`` checks the copy against the entry array in every other case.
