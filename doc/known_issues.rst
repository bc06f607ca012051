Known issues
============

Each line is a missing feature, a failing test, a missed target or a weakness
that is known, with its reason.

Features not built yet
----------------------

* Read gate, read eye, write eye, two-dimensional Vref and tracking jobs are
  not yet exercised at the top level, and the training and drift targets are
  not yet measured.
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

Top-level tests
---------------

* ``top_reset_each`` fails: after ``phy_rst_ni`` is released, the first APB
  access (started on the second rising edge, as the Resets section allows)
  takes 4 wait states, and with both resets released together the access
  started on the fourth edge takes 2. The block leaves reset on the sixth
  edge after the PHY reset is released instead of the second.
* ``top_wl_lane_words`` fails: every training job writes the result words of
  all five lanes, so a lane outside the mask, or lane 4 of a build without
  ECC, gets its words overwritten (with 0) where the microcode document says
  they keep their old values. ``top_wl_basic_ecc_off`` runs the same check
  with ``+TLM_WAIVE_LANE_WORDS``, which reports these words as notes.
* ``top_dfi_violation`` fails: after the controller drives a command inside a
  leveling window, DFI_ERR and ``ERR_COUNT[10]`` are raised, but 4,000 cycles
  later the window is still held, MR1 still has the leveling bit and the job
  still reads running.
* The top-level testbench compiles under Verilator, where ``apb_map``,
  ``wl_basic``, ``patch_wl_mid`` and ``patch_reject`` pass. ``reset_each``
  also reports an APB stability assertion there that the simulator does not
  report.
