Known issues
============

Each line is a missing feature, a failing test, a missed target, a check that
is not run, or a weakness that is known, with its reason.

Checks not run
--------------

* ``make pnr``, ``make equiv`` and ``make gls`` run outside CI and were last
  run on the RTL of this branch only (``doc/signoff.rst``).
* The equivalence proofs run with the control rule off, because the block
  reset synchronizer samples ``rst_ni`` as data and the rule finds no partner
  for its last flop. Glitches on register clears are not checked by the
  proofs. ``make pnr`` checks instead that every clear of the routed design
  comes from a register, a tie cell or a reset port through buffers and
  inverters, which is a structural check and not a proof.
* The final design-rule check counts by the router's rules. Its stricter
  reading (staggered line ends, cuts at tight line ends) was not examined.
  The platform's KLayout deck has not been run to completion on the GDS (one
  try was stopped after 31 minutes).
* The gate-level runs are untimed (no SDF). Timing rests on the sign-off
  timing of the routed design.
* ``make coverage`` is not part of CI, because its Verilator builds of the
  top-level testbench take about half an hour. Its last run measured 95.9% of
  lines and 98.0% of branches with the unit tests and part of the top-level
  list, and it failed on seven cover properties that no test reached:
  ``GrantAtBound`` and ``Expired`` in the window handshake (their top-level
  tests had not found the assembler output in that run),
  ``RequestWaitsForRelease``, ``MoveDown_C`` of the tracking engine,
  ``Full_C`` of the descriptor queue and ``EventInClearCycle`` of the
  sequencer.
* ``make synth`` checks hold on an ideal clock without wires, and reset
  recovery and removal are not timed before placement. ``make pnr`` times
  both after routing. The RAM macro's library has one corner, which is used
  for both.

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
* The top-level testbench builds under Verilator, but the build of the whole
  list takes about half an hour, and the list has only been run there in
  part.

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
* The ctx and seq unit testbenches fail under Verilator when flops start at
  random values, because their reset is low from the declaration and gives no
  falling edge at time zero. The coverage runs start flops at zero.
