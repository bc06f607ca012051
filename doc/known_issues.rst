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
  recovery and removal are not timed before placement. The RAM macro's
  library has one corner, which is used for both.

Control-flow checking
---------------------

* Of 6,025 PC, stack and word upsets that alter control flow in
  ``fault_campaign``, 99.9% are detected within ``CFC_TIMEOUT``, which meets
  the 95% target, but three PC upsets are detected late (83 to 410 cycles)
  and six are missed. In most of them the PC lands on a word of another block
  at the same body position. The campaign predates the block-end tags and
  the event wait bound, which now catch a wrong CALL at the call and a WAITE
  for an event that never comes at ``WAIT_LIMIT`` (``top_block_end_tag``,
  ``top_wait_bound``), and it has not been run since.
* A RET of another block at the right body position, a jump or return within
  one entry class and a call onto the recovery vector pass every check. The
  microcode document names the class limit, the other two are not named
  there.
* The fault campaign injects no upsets into overlay code, redirects, loop
  counters, flags, registers or the wait timer, and runs one seed.

Top-level tests
---------------

* ``top_wait_bound`` runs out the sweep wait of commands 1 to 4 and of the
  tracking pass, but not the wait in ``sweep_pause``, which follows a
  refresh-owed event and lasts one sweep point. No ``WAIT_LIMIT`` lies
  between the two waits at the specification's limits, so that wait is not
  run out by any top-level test.
* ``top_wl_lane_words`` fails: every training job writes the result words of
  all five lanes, so a lane outside the mask, or lane 4 of a build without
  ECC, gets its words overwritten (with 0) where the microcode document says
  they keep their old values. ``top_wl_basic_ecc_off`` runs the same check
  with ``+TLM_WAIVE_LANE_WORDS``, which reports these words as notes.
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
