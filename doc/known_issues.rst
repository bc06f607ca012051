Known issues
============

Each line is a missing feature, a failing test, a missed target, a check that
is not run, or a weakness that is known, with its reason.

Checks not run
--------------

* ``make pnr``, ``make equiv`` and ``make gls`` run outside CI. They were run
  on the release RTL and passed (``doc/signoff.rst``), but CI does not repeat
  them, so a later RTL change is not laid out until someone runs them again.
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
* ``make coverage`` runs only the tests that add a point to the rest
  (``dv/coverage/skip``), drawn from one run. An RTL change can leave a point
  that only a skipped test hit, and the list must then be drawn again. The
  census counts the default build only, and no test of the builds without
  the overlay runs under coverage, so their generate branches count nowhere.
* The random start of ``make test`` runs the RTL in two states, so its
  ``$isunknown`` checks and ``_KNOWN`` assertions cannot fail there. The
  sixteen ``_x`` lines of the test lists run in four states from unknown
  values and check them, and so do the runs of ``make mutants``, but the rest
  of the lists does not. The simulator marks its two-state mode as a trial.
* A block reset or PHY reset made by a flop that starts at 0 acts only at the
  first clock edge, so the testbenches judge nothing at that edge (models,
  assertions and the ctx checks). A fault that shows only at the first edge
  after power-on is not seen.
* Synthesis writes its run record, which turns a failing SDC line into a
  failed run, to ``/synth.run.json`` instead of the build folder, because
  ``tools/tools.mk`` expands ``SYNTH_OUT`` before the recipe sets it. The
  check still acts, but two synthesis runs at once share the file, and where
  the root folder is not writable the run fails.
* ``make synth`` checks hold on an ideal clock without wires, and reset
  recovery and removal are not timed before placement. ``make pnr`` times
  both after routing. The RAM macro's library has one corner, which is used
  for both.

Control-flow checking
---------------------

* Of 4,070 upsets of the target population that alter control flow in
  ``fault_campaign`` (``make test``), ``fault_campaign_seed2`` and
  ``fault_campaign_seed3`` (``make regress``) on the ROM 0x25E1B0B3, 4,055
  (99.6%) are detected within ``CFC_TIMEOUT``, which meets the 95% target.
  Nine of the 15 escapes are upsets of the hit bit of a taken redirect, after
  which the replaced ROM code runs on a legal path that no check can see. On
  its own that site reaches 89.2% (74 of 83). In the other six, three PC
  upsets and three false CAM hits land on the entry of a block of the same
  entry class, and one of the false hits is caught 2,637 cycles late.
* Upsets of the loop counters (98 that altered control flow), the registers
  (47) and the WAITT timer (55) are never detected. A wrong count or branch
  operand leads along edges that pass every check, and a stretched WAITT is a
  legal wait, bounded by the 24-bit timer, during which the timeout holds.
  The event wait bound covers WAITE only. ``doc/verification.rst`` gives the
  table.
* A jump within one entry class passes every check, as the microcode
  document says, and the tags do not change it because it reaches no
  block-ending word of another block. The same holds for a call whose target
  lands on the recovery vector, because vectors and subroutines share the
  constant zero. The one-seed campaign before the patched runs saw such a
  call, and the present draws do not reach it.
* The campaign upsets neither the CAM's entries nor the state of the patch
  manager, which the bench models, nor the sequencer's flags and pending
  events.

Top-level tests
---------------

* The reference model does not model the lane mask of a sweep. It takes the
  edge unit's results from the words the job leaves in the result RAM, so the
  words of a lane inside the mask are checked against the rank model's truth
  by the tests, not by the model.
* The reference model predicts errors of classes 1 to 8 only. The capture
  errors of ``top_cmd_before_record`` and ``top_track_tick_error`` are checked
  by the tests against the specification, and the pause-wait case of
  ``top_wait_bound`` is checked without the model, because the model cannot
  choose which event wait runs out.
* The PHY model reports any code change while a burst waits for its capture,
  including the restore after a detected error that the specification
  allows. Tests that provoke an error in a group (``top_abort_restore``,
  ``top_refresh_hold_overrun``) switch that report off around the error.
* Of the top-level tests, only ``top_rec_release_limit_halt`` fails when the
  command engine's refresh count stops (mutant M34). The recovery routine
  starts its release poll again on that count, but at ``T_RFC`` 600 the
  release of ``top_rec_release_800_600_halt`` and ``_retry`` ends within the
  128 polls without a restart, and in ``top_rec_release_limit_retry`` the
  retry's request waits for the old window in any case. ``dce_unit`` checks
  the count itself (M33).

Design
------

* The ROM holds 2,008 of its 2,048 words (``make ucode``), so a larger ROM
  routine must come from the patch overlay.
* The unit test never sends a descriptor in the cycle the descriptor queue
  times out, so the head copy of the queue is not exercised for that case.
  ``HeadCopy_A`` checks the copy against the entry array in every other case.
* ``ReleaseProgress`` starts its count again at every refresh, and so does
  the recovery routine's wait for the release. Above the ``T_RFC`` limit, or
  after a fault that keeps the live settings apart from the committed ones,
  refreshes can hold the release off for ever. The assertion then does not
  fire, and the routine polls until firmware resets the block instead of
  halting.
* The block takes each capture for the oldest command still waiting and
  knows no lower bound of the capture latency, as the interface says. A
  capture beyond the PHY's one per command is therefore taken for the head,
  and every later capture of the train is taken for the command ahead of its
  own. The surplus is found only when a capture meets an empty queue, which
  is a capture error but can come after the sweep has written its results.
  With a capture added in the cycle after the first read of a gate sweep
  point, the pattern and edge unit testbench found tap 21 where the truth was
  20 (a probe, not a test of the suite). Whether a tracking pass can commit
  such a move before the error is raised was not checked.

Scheduler
---------

Checks not run:

* ``make coverage`` gates the scheduler's lines and branches at 90% and needs
  every ``CPT_MCS_COVER`` hit (all 54 were, at 99.7% of lines and 99.6% of
  branches). The maintenance unit is short of full coverage. No test reaches
  lines 245-246 (a refresh paid at the credit floor) and 567 (the default
  arm of the state machine) of ``cpt_mcs_ref.sv``, nor the false arms at 472
  (CKE low in a sequence that is not a PHY-master window) and 546 (a window
  refresh not yet fresh).
* Four scheduler exclusions stand in ``dv/coverage/exclusions``, keyed to
  line numbers: the bare ``return`` arms of ``cpt_mcs_resp.sv`` (66, 70-72),
  ``cpt_mcs_pick.sv`` (612) and ``cpt_mcs_ref.sv`` (751), which Verilator
  does not count, and the assertion-only collision flag of
  ``cpt_mcs_dfi.sv`` (615). An edit above those lines must move them.
* ``make coverage`` runs 31 of the scheduler's tests. The others are in
  ``dv/coverage/skip``, drawn by ``dv/coverage/redundant.py`` from one run, so
  an RTL change can leave a point that only a skipped test hit, and the list
  must then be drawn again. Lines added to the lists after that drawing run
  under coverage until the next one. ``mcs_fig_refresh`` is left out for its
  cost without its points being measured.
* ``make coverage`` of both blocks took 87.0 CPU-minutes (44.9 of builds and
  42.1 of runs) and 760 s of builds and runs in one clean ``.ci/run`` on
  eight cores, whose whole run took 150.9 CPU-minutes of CI's 180.
* ``make synth-mcs``, ``make pnr-mcs``, ``make equiv-mcs``,
  ``make equiv-diff-mcs`` and ``make model`` run outside CI, so a later RTL
  change is not laid out or proved until someone runs them again
  (``doc/mcs/signoff.rst`` gives the commit of the last run). ``make gls-mcs``
  runs outside CI too.
* The gate-level runs of ``make gls-mcs`` are untimed (no SDF) and use the
  typical cell models, so timing rests on the static timing of
  ``make synth-mcs`` and ``make pnr-mcs``. They run the synthesized netlist
  unless ``MCS_GLS_NETLIST`` names the routed one, which was run that way
  for the release.
  ``mcs_fig_refresh`` counts 100 tREFI there instead of 1,000. The X
  check covers control outputs only, and data is judged by the reference
  model alone.
* The PDK has no model of ``fakeregfile_32x46``. The gate-level model is our
  own, written from the macro's pins and the wrapper's behavior, and has not
  been compared with the macro itself. Only tests that fill the response
  slots read it.
* The scheduler's equivalence proofs run with the control rule off, as those
  of Catalpa-PTS do, and the rule was not tried on it. Glitches on its clears
  are covered only by the structural check of ``make pnr-mcs``.
* The scheduler's changed-netlist check runs on the synthesized netlist only.
  It took 746 s, and once 1,783 s of its 1,800 s budget on a heavily loaded
  machine, so on a busier one it can end without an answer, which fails the
  target.
* The scheduler's GDS has not been through the platform's KLayout deck. Its
  final design-rule check counts by the router's rules only.
* ``make equiv-mcs`` writes its reference from the RTL as it stands, not from
  the RTL that ``make synth-mcs`` read. After an RTL change between the two,
  a proof ended INCONCLUSIVE rather than with a difference, so the two must
  run on the same RTL.
* The pipeline model takes about two minutes on eight threads; on two cores
  it may pass the five-minute limit of ``make model``. The message model
  checks progress as an invariant, not as a liveness property.

Failing tests and missed targets:

* ``mcs_reset_first_cycle`` fails under Verilator (``make coverage``) with the
  assertion ``ApbAccessAfterSetup`` of ``cpt_mcs_regs`` at 1,979 ns, while it
  passes under the simulator of ``make test``. The test forces the APB pins a
  quarter period after the clock edges and releases them a cycle later. The
  forced signals are driven by the APB model's output ports, and the likely
  cause is that Verilator keeps a released value until that driver changes,
  where the standard gives the driver back at the release. This reading of
  the code was not confirmed by a run, and the test is in
  ``dv/coverage/skip``.
* ``mcs_s2_four_misses`` and ``mcs_pick_s2_four``: with four misses to four
  rows of one bank behind a row-hit stream, the last is issued 328 cycles
  after acceptance against the target of AGE_LIMIT + 64 = 320. Activates to
  one bank are ``T_RC`` (19 cycles) apart, so at the reset timings the fourth
  row cannot open before about 256 + 13 + 3 × 19 cycles. Two misses meet the
  target (290 cycles).

Weaknesses:

* ``make synth-mcs`` meets setup by 95.7 ps at the slow corner, but only by
  8.8 ps with estimated layout wires. The margin moves by tens of ps with
  unrelated RTL changes (a first form of the DFI unit's held read answer
  missed by 18.2 ps and another by 376 ps, both on paths outside that unit),
  and the path from the maintenance unit's ``hold_q`` through the picker into
  ``u_bank.quiet_o`` has missed more than once. The routed figures are in
  ``doc/mcs/signoff.rst``.
* The refresh credit matches the DRAM's own count only if the DRAM starts
  counting at the block's first refresh after ``INIT_DONE``. A firmware REF
  between the initialization ZQCL and ``INIT_DONE``, or a count restarted by
  the DRAM itself (a ``T_REFI`` change, ``cke`` low), can leave the DRAM one
  refresh further behind than the credit. The same holds when the PHY's
  ``T_REFI`` is longer than the block's.
* A training request at eight pulled in waits up to ``T_REFI`` cycles for a
  tick, so a PHY grant bound below that gives up the training window.
* A poisoned beat with one more bit flipped can decode as corrected.
* The reference model finds an injected burst by its data among the states
  the queued writes of its address may give. Two queued writes of one address
  that would leave the same burst cannot be told apart, and the model then
  takes the address as unknown and counts the injection as not placed
  (``mcs_ecc_inject_many`` requires none).
* The host model's check that ``valid`` never waits for ``ready`` runs only
  where a test holds both readies low for stretches (``mcs_host_stall``),
  because a stretch must outlast the longest response of the traffic.
* The equivalence proofs of the mutant rows (``make mutant-proofs``) compare
  the unit's outputs with the assertion macros compiled out, and start the
  registers without reset at zero in both copies rather than at any equal
  value.
* The message model leaves out decode errors, empty-mask writes, the scrub
  reserve and the read path's resynchronization; the pipeline model leaves
  out a second write entry, scrubs, ZQ, MRS and the firmware queue.
* The picker's proof (``formal/mcs_pick``) drives four read and four write
  entries with two row bits. It holds only as far as its assumptions about
  the units around the picker hold. The bank unit's ready bits are taken to
  honour every command up to the cycle before, the slot count never to show
  a taken slot, an entry to keep its bank and row while valid, and a picked
  command to be gone from its entry in the next cycle. An entry picked again
  two or more cycles later is therefore not excluded by the proof.
* The DFI unit's proof (``formal/mcs_dfi``) limits ``RD_LATENCY`` to 40 and
  ``RD_SLACK`` to 3. It does not show that a head tag whose window has
  passed always starts a resynchronization, nor that the windows of two
  reads in flight never overlap, so that a burst pairs only with its own
  read. Both need an invariant over every tag in the queue. With such an
  invariant and the picker's spacing as an assumption, the induction did not
  finish in 25 minutes. The unit's assertions (``WindowsApart``,
  ``PairOwnWindow``, ``LostBeforeNextWindow``) check the rule in simulation,
  and ``formal/mcs_pick`` proves the spacing.
* The answer order is proved only at ``RD_SLACK`` 0. Above it a held answer
  must be shown to leave before the next head's window ends, which needs the
  dues of every tag in order, and that induction did not finish in 15
  minutes.
* The read window rule is checked by the bounded ``window`` task of
  ``formal/mcs_dfi``, not proved. It runs 20 cycles from reset at
  ``RD_LATENCY`` 4, so it checks no other latency, holds only a few reads in
  flight at a time, and reaches a read after a resynchronization only when
  the error comes early and ``RD_SLACK`` is small.
* The intake and queue proof of ``make formal`` (``formal/mcs_queue``) holds
  for two burst addresses, byte masks in two halves and at most three read
  and three write entries in use, so it never reaches a full queue or the
  stalls that come with one. Those are left to the unit and top-level tests.
  The ECC proof checks the decoder's own rules (clean beats pass, a
  correction gives a codeword, an even syndrome is uncorrectable) on beat 0
  only; its end-to-end checks cover all eight beats.
