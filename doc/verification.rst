Catalpa-PTS verification
========================

Coverage
--------

``make coverage`` builds every testbench of ``dv/unit/testlist`` and
``dv/tests/testlist`` under Verilator with line and branch coverage and the
cover properties (``--coverage-line --coverage-user``, assertions on). It runs
every test of both lists with its seed, plusargs and parameters, merges the
data of the passing runs with ``verilator_coverage`` and prints a table per
RTL file. ``dv/coverage/run_coverage.py`` does the builds and runs, and
``dv/coverage/report.py`` the table. CI runs the target after ``make test``.

The target fails when a testbench does not build, a test fails (a listed known
failure excepted), a data line cannot be parsed, lines or branches of the RTL
as a whole are below 90%, a cover point was never hit or an exclusion matches
nothing. The cover points are the cover properties of the RTL and those of the
top-level testbench's checkers.

We count a point once per source location, summed over every instance and
run, so a module that is used in several testbenches gets the union. A census
build of ``cpt_top`` is elaborated and stopped at time zero, and its points are
added with no hits, so RTL that no test reaches still counts against the
total. A line is hit when every block that contains it was entered. A branch
is one arm of an ``if`` or of a ``?:``. ``dv/coverage/coverage.vlt`` switches
the line and branch counters off in the testbench code, which keeps them out
of the build.

Each testbench and parameter set is built once, and all of its tests run from
that one binary. Four builds run at a time, the four top-level parameter sets
first, and the tests of a build start as soon as it is done. The C++ is
compiled at ``-O0`` and split into files of about 20,000 statements, because
the builds take most of the time and the runs are short. The top-level
testbench starts every test in a process of its own, since a process is built
as one C++ function with every task it calls copied into it. With all tests in
one process that function was 69 MB of C++, and its build took about half an
hour. The APB master likewise runs its transfers in one process of its own.
A test takes over the random state of the setup process, so that it draws the
same numbers as when the setup called it.

Exclusions are listed in ``dv/coverage/exclusions``, one per line with its
reason, and the report prints how many points each one removed. None is keyed
to line numbers.

========================  ========  ===========================================
File                      Selector  Reason
========================  ========  ===========================================
``rtl/cpt_ucode_rom.sv``  ``case``  One case item per ROM word of the table the
                                    assembler writes. The assembler's tests
                                    check the table against its image.
========================  ========  ===========================================

``COVERAGE_JOBS`` (the machine's core count by default) sets how many
compiles and runs go at a time. Measured with ``make coverage
COVERAGE_JOBS=4`` from a clean build folder (156 tests, 23 builds and the
census), which took 8 minutes 19 seconds of wall time on four cores. The
builds ended after 6.5 minutes, and ``fault_campaign``, at 3.5 minutes the
longest run, took most of the rest.

===================  ===================  ==================
Scope                Lines                Branches
===================  ===================  ==================
RTL total            1602 / 1635 (98.0%)  754 / 766 (98.4%)
===================  ===================  ==================

All 61 cover points were hit: the 59 cover properties of the RTL and the two
of the top-level checkers (``MstrWindowCover``, ``UpdWindowCover``). Of the
seven missed in the run before, ``GrantAtBound`` of ``cpt_dce_win`` comes
from ``dce_unit`` and the ``top_wl_grant_last_cycle`` lines, ``Expired`` from
``dce_unit`` and the grant-withholding and ``irq_causes`` tests,
``RequestWaitsForRelease`` from the ``top_meet_track_during_job`` lines and
``EventInClearCycle`` of the sequencer from ``fault_clean`` and
``fault_campaign``. ``Full_C`` and
``PushAsLastPops_C`` of the descriptor queue come from a directed case of the
pattern and edge unit test, which fills the queue to its 32 entries and then
issues a read in the cycle the only queued one is captured. ``MoveDown_C`` of
the tracking engine comes from the same test, whose per-bit tracking run now
moves the read eyes down. The two known failures (``top_wl_lane_words`` and
``top_swap_back_to_back_track``) are left out of the merge.

The census covers the default build (``PatchEnable`` = 1, ``EccEnable`` = 1)
only, so generate branches of the other builds count only where a test builds
them.

Initial state
-------------

Every run starts its flops from random values, with assertions on. The
testbenches declare their resets released and assert them in the update region
of time zero, so every asynchronous reset sees a falling edge, whatever a
simulator does at time zero.

==================  ===============================================================
Run                 Start
==================  ===============================================================
``make test``       The RTL modules of the test's file list run in two states from
                    values drawn from the test's seed, and the testbench runs in
                    four states. The options are ``SIM_START`` and ``SIM_PART`` of
                    ``tools/tools.mk``.
``make coverage``   Every variable without an initial value, in the RTL and in the
                    testbench, starts at a random value drawn from the test's seed
                    (``+verilator+rand+reset+2``).
``make mutants``    Four states, every flop unknown until its reset.
``make formal``     Every register from reset.
==================  ===============================================================

In the two-state part of a ``make test`` run no value is unknown, so
``$isunknown`` checks and the ``_KNOWN`` assertions of the RTL cannot fail
there. The four-state runs of ``make mutants`` still see them. Note that the
simulator takes a module name that the design lacks without a word, so the
runner names only modules of the file list.

A reset that one of the block's own flops makes (the PHY reset synchronizer
and the block reset of ``cpt_rst_ctrl``) gets no falling edge at time zero
when that flop starts at 0, so the flops behind it keep their start values
until the first rising clock edge, where their reset branch runs. In a
four-state run they are unknown until then. The testbenches allow for that
one edge. The top-level bench shows an idle command bus and no request or
training strobe to its models up to the first edge, and it and the DPI and ctx
benches switch assertions on only after that edge. The ctx bench judges
nothing at the first edge, and its resets are held for three more.

Formal proofs
-------------

``make formal`` runs every task of every ``.sby`` file under ``formal/`` with
SymbiYosys and prints one row per task. Any status other than PASS (FAIL,
ERROR, UNKNOWN or a time-out) fails the target. Each harness instantiates one
unit, constrains its inputs to what the surrounding units can drive, and
checks the unit against a small reference model written from the design
description. The ``prove`` task is k-induction at depth 8, so a pass holds for
every trace from reset. The harness also asserts invariants that tie the
unit's state to the model, because the induction needs them. The ``cover``
task shows that the interesting cases are reachable, so the proofs are not
vacuous.

==============================================================  ====================================================================  =========================
Harness                                                         Property                                                              Unit assertions
==============================================================  ====================================================================  =========================
``wbuf``                                                        Every committed write-buffer entry leaves exactly                     ``WbDrainWhenDue``,
                                                                once, in order, with its kind, address and data, one ``WbEntryKept``
                                                                per cycle while any is committed. An error drops
                                                                exactly the uncommitted entries, and no entry leaves
                                                                before its checkpoint. The fill never passes 16.
``dce_win``                                                     The block owns the command port only while its                        ``OwnOnlyAfterAck``,
                                                                PHY-master request and the controller's ack are high                  ``PendingBoundLive``,
                                                                (given a controller that raises an ack only on a
                                                                request and holds it while the request is up).
                                                                A request rises only with both acks low and is held                   ``ExpireDone``
                                                                until its ack or the bound. ``win_done`` follows a
                                                                request within bound + 1 cycles.
``pat_queue`` At four entries, captures pop the descriptors in                                                                        ``ErrDiscardsAll_A``,
                                                                order, each exactly once, and a push is refused only                  ``PopInOrder_A``
                                                                when full without a pop. The time-out fires exactly
                                                                when the head has waited past the limit. After an
                                                                error every descriptor still due is discarded.
``cfc_sig``                                                     The signature stack depth follows calls, returns and                  ``PushClears``,
                                                                vectors. A return restores the (Sreg, Areg) pair of                   ``PopRestores``
                                                                its call, and overflow, underflow and a depth that
                                                                differs from the sequencer's raise the stack error.
``patch``                                                       The active overlay bank is never written and serves                   ``NoBankWriteLocked``,
                                                                fetches only. The active CAM bank keeps its entries.                  ``HeaderFrozenLocked``,
                                                                While the shadow is locked no bank, CAM or header                     ``SwapAtSafePoint``,
                                                                write lands. A swap happens only at a safe point.                     ``ActiveBankKept``
==============================================================  ====================================================================  =========================

The unit assertions state the same rules in the terms of each unit and run in
every simulation. The harnesses read the RTL with ``SYNTHESIS`` defined, which
removes the concurrent assertions, and use immediate assertions instead.

Measured with ``make formal`` (five harnesses, ten tasks, four at a time):

=============  ==========  =============  ===========
Harness        Prove       Cover depth    Status
=============  ==========  =============  ===========
``wbuf``       k = 8       24             PASS
``dce_win``    k = 8       24             PASS
``pat_queue``  k = 8       24             PASS
``cfc_sig``    k = 8       24             PASS
``patch``      k = 8       48             PASS
=============  ==========  =============  ===========

The whole target took about 5.5 minutes on 8 cores. The ``pat_queue`` proof
takes about 5 minutes of that and the ``patch`` cover about 4.5, because a
swap needs a full verification pass of at least 44 cycles.

Note that the harnesses name internal registers of their units for the
induction invariants, so a rename inside a unit breaks its harness. The
descriptor queue is proved at four entries and the other units at their
shipped sizes. The command engine's issue path, the release gate and the
controller-side mux of ``cpt_dce`` are not proved, and neither are the read
path of the write buffer, CRC and verification of the patch manager, the
sequencer and the checker's block FSM. The base case of the ``patch`` proof
is eight cycles, which does not reach a locked shadow, so a fault there shows
up as UNKNOWN rather than as a counterexample. The target still fails on it.

Fault injection
---------------

The fault campaign measures how well the control-flow checker catches
single-bit upsets in the sequencer. Its testbench, ``dv/fault/tb_cpt_fault.sv``,
holds only ``cpt_seq`` and ``cpt_cfc``, connected as in ``cpt_top``. A
behavioral memory serves the ROM port with one cycle of read latency, the
overlay port returns zero words and the redirect CAM never hits. The other
units are deterministic stubs: unit registers answer with fixed data in the
next cycle, the write buffer is always ready and answers reads after a fixed
latency, the command port drops ready in a fixed pattern, a window request is
answered after a fixed delay (every fourth one refused in some schedules),
sweeps and groups end after fixed delays, and the command, tick and
refresh-owed events come on a fixed schedule. Since nothing in the bench
depends on chance once a schedule is drawn, a run with an upset is cycle for
cycle the same as the run without it until the upset takes effect.

Programs and schedules
~~~~~~~~~~~~~~~~~~~~~~

Two kinds of program run in the bench. The ROM image of ``make ucode`` runs
one command from its idle loop (codes 1 to 5 and 7, and code 6 followed by
one tracking tick), and the run ends when the sequencer is back in the idle
wait. ``dv/fault/gen_programs.py`` writes 48 random programs (generator seed
0x5EED), assembles each with ``ucode/cpt_asm.py`` at ROM addresses and packs
them into ``build/ucode/fault``. They hold straight-line ALU, unit-register and
result-RAM work, if and if-else branches on flags and group results, counted
loops up to two deep, calls two deep, timer and event waits, window requests
with groups, and sweeps. Such a run ends at its HALT. Every run draws its own
stub schedule from the seed given in ``+FAULT_SEED``.

``CFC_TIMEOUT`` is programmed to the image's longest block, as the assembler
reports it, plus 32 cycles. That gives 102 cycles for the ROM (``LongestBlock``
of 70) and 44 to 52 cycles for the random programs.

Upsets
~~~~~~

Each upset flips one bit for one cycle, at a cycle drawn over the whole
fault-free run, so waits and stalls are hit as often as they occur. The
testbench forces the flipped value in the second half of the cycle and
releases it before the next edge. A register keeps the forced value until its
next update, so this acts exactly like an upset of the flop.

==================  ==========================================  ==========================
Site                Signal                                      Bits
==================  ==========================================  ==========================
PC                  ``u_seq.u_fetch.fetch_pc_q``                12
Call stack          ``u_seq.u_exec.u_stack.entries_q``          One of the live entries
                                                                (below the call depth), 12
Fetched word        The ROM data port of the sequencer (a net,  32
                    forced through the next clock edge)
Signature register  ``u_cfc.u_sig.sreg_q``                      16
==================  ==========================================  ==========================

The assertions of ``cpt_cfc_sig`` (``PushClears`` and ``PopRestores`` fired)
report an upset of ``sreg_q`` themselves, so the assertions of that instance
are switched off during the runs with an upset there.

Definitions
~~~~~~~~~~~

Every run without an upset records the words handed to the checker
(``cfc_word_o``, PC and word). A run with an upset compares its own words
with that list in order.

* An upset alters control flow if a handed word differs in PC or value from
  the fault-free word at the same position, or if the run hands fewer words
  than the fault-free run by its end. An upset that does neither has no
  effect and is left out of the rate.
* The divergence is the cycle of the first differing word. For a run that
  only stops handing words, it is the cycle in which the fault-free run
  handed the first missing one.
* An upset is detected if ``err_o`` pulses after it, with any class. The
  latency is the number of cycles from the divergence to the ``err_o``
  pulse, waits and stalls included. A detection is within the bound when the
  latency is at most ``CFC_TIMEOUT`` + 1, because ``err_o`` follows the
  timeout by one cycle.
* After every detection the sequencer must raise ``cfc_exec.vector`` and its
  next handed word must be the recovery vector (0x004). A run that does not
  fails the test.
* An upset of the signature register changes no fetched word. We count it as
  effective when the next block event after it reads the register (a SIGD,
  which forms s, or a CALL, which pushes it). When a SIGS, RET or vector
  overwrites the register first, or the program halts, the upset is counted
  as overwritten or never checked. Its latency is taken from the upset.

A run with no detection is watched for 16,384 cycles past the divergence, so
that a late detection can be told from a miss.

Results
~~~~~~~

Two tests of ``dv/tests/testlist`` run under ``make test``. ``fault_clean``
runs 1,000 programs with no upset (371 ROM jobs and 629 random programs with
their own schedules, 1,536,122 cycles in all) and passes when none raises an
error and each finishes. ``fault_campaign`` draws 105 images (35 ROM jobs,
five of each command, and 70 random program runs) and injects 25 upsets per
site into each, into the call stack only in runs that make calls. Its
fault-free runs are clean runs too. It passes only when at least 95% of the
PC, stack and word upsets that alter control flow are detected within the
bound and no clean run raises an error. A detection after the bound counts as
a miss.
The two take a few seconds and about half a minute in the simulator.

Measured with ``make test`` (``fault_campaign``, seed 1, ROM identifier
0x1E2653C3):

=================  ========  =====  =======  ========  ====  ======  ======  ===========  =====
Site               Injected  Held   Altered  In bound  Late  Missed  Rate    Worst in     Worst
                                                                             bound
=================  ========  =====  =======  ========  ====  ======  ======  ===========  =====
PC                 2,625     1,084  2,348    2,339     3     6       99.6%   55           410
Call stack         2,375     982    2,375    2,375     0     0       100%    2            2
Fetched word       2,625     1,072  1,302    1,302     0     0       100%    1            1
PC, stack, word    7,625     3,138  6,025    6,016     3     6       99.9%   55           410
Signature reg.     2,625     1,114  2,180    2,180     0     0       100%    357          357
=================  ========  =====  =======  ========  ====  ======  ======  ===========  =====

"Held" counts upsets injected in a cycle in which the sequencer was waiting or
stalled. Latencies are in cycles. For the signature register "Altered" counts
the effective upsets and the latency runs from the upset, because the next
check may come after a wait or a whole subroutine. Of its other 445 upsets,
432 were overwritten before use and 13 were never checked before the end.

The classes raised were, for the PC, ENTER_EXIT 1,235, ILLEGAL 588,
BLOCK_LEN 317, SIGNATURE 200 and STACK 2; for the call stack, ENTER_EXIT
1,419, ILLEGAL 549 and SIGNATURE 407; PARITY for every fetched word; and
SIGNATURE for every signature-register upset. Every detection entered the
recovery vector, and ``fault_clean`` saw no error in 1,000 runs.

The rate meets the 95% of the specification. Three PC upsets were detected
late and six were missed, and these escapes are listed in the known issues. In seven of them the PC lands on a word of
another block at the same distance from the block start, so the header order
and the body count still hold, and in two a branch or call target flips:

* A CALL of another block takes the place of the word. The wrong subroutine
  is entered with cleared signature registers and passes every check, so the
  error shows only at the block entry after its return. For example, in a
  random program a flip of PC bit 7 at 0x0FD fetches the CALL at 0x07D, and
  SIGNATURE comes 410 cycles later. The three late detections (83 to 410
  cycles) are of this kind. A foreign SIGA followed by its block's CALL does
  the same.
* A WAITE of another block takes its place. When its event never comes (a
  sweep or group that was never started, or a second command) the sequencer
  hangs, and since the timer holds while waiting nothing is detected. Three
  misses are of this kind, one of them in the ROM's idle loop. A WAITT in the
  same place delays the detection by its wait, which does not count toward
  the timeout.
* The rest of the block comes from another block that ends in a RET at the
  same position. The return restores the caller's signature, so nothing is
  detected (one miss, in ROM job 1, where a flip of PC bit 3 at 0x237 fetches
  0x23F).
* A jump into a block of the same entry class passes, as the microcode
  document says of jumps within one class. In a random program the loop head
  and the block after its BLC share a class, so a flipped join jump skips the
  loop (one miss).
* A call whose target flips onto the recovery vector passes, because vectors
  and subroutines share the class of constant zero (one miss).

Counted without waiting and stalled cycles, one of the three late detections
(26 of its 83 cycles) would be within the bound.

Limits of the campaign
~~~~~~~~~~~~~~~~~~~~~~

The bench runs without the patch manager, so the overlay, the redirect CAM and
mid-block redirects see no upsets. The error inputs of the other units are
tied off, and the stubs are not the real units, so a wait that the real engine
would end with an error can hang in the bench. Only single-bit, single-cycle
upsets of the four sites are injected, and no other sequencer state (loop
counters, flags, the register file, the wait timer). One seed is run in ``make
test``, and the figures depend on the programs drawn. A different draw of the
random programs (the same generator with its random calls in another order)
gave 3,997 of 4,008 (99.7%) on those programs, with 3 late detections and 8
misses. Three of the misses were call-stack upsets, in which the return
address lands on the header of a block of the same entry class. The testbench
also builds and gives the same table under Verilator with ``--binary --timing
--assert``, with a warning for each forced register that it is driven from two
processes.

Training and drift targets
--------------------------

The training and tracking tests (``dv/tests/test_train.svh``) run ``cpt_top``
against the PHY and rank models with controller traffic. The PHY model draws
its truth from the seed: a leveling tap per lane, a gate window of eight taps
per lane, and per bit a read eye and a write eye. The read eye has a half width
of 10 taps at the lane's best read Vref and loses one tap for every 2 codes
away from it. The write eye has a half width of 9 taps at the DRAM's best
VrefDQ and loses one tap for every 3 values away. The tap on an eye's edge
passes each burst with a probability of one half, so we accept a trained delay
or an eye edge one tap off the truth (the center also rounds down). An eye
that runs past tap 0 or the last tap must be flagged, and its code must sit at
the center of the clipped bounds. A read Vref or VrefDQ choice passes when its
eye is at most one tap narrower than that of the best step of the sweep. Under
drift the limit is the specification's two taps.

The figures below come from the tests of ``make test`` with the seed of the
test list. Every full-training run uses the reset timing registers (``T_REFI``
3,120, ``T_RFC`` 140), 64-tap sweeps and 16 Vref steps.

============================  ============================  ===================  ========================
Target                        Test                          Measured             Result
============================  ============================  ===================  ========================
Full training of five lanes   ``top_train_full`` (16        200,168 cycles from  Met, every result
below 2,000,000 cycles        bursts, capture latency 24,   the ``CMD`` write    within tolerance
                              ``SETTLE`` 8)                 to the interrupt
Same, four lanes              ``top_train_full_ecc_off``    199,999 cycles       Met
Same, one burst per point     ``top_train_full_one_burst``  93,942 cycles        Met
Trained centers within two    ``top_track_drift``           2 taps               Met
taps under drift
Tracking window below 200     ``top_track_drift``           190 cycles (189 in   Met
cycles at latency 24 and                                    ``WIN_LEN_LAST``)
``SETTLE`` 8
============================  ============================  ===================  ========================

Burst k of a training group uses column 8k of ``TRAIN_ROW``, so the 16 reads
of a write-eye point find the 16 bursts that its writes stored. In
``top_train_full`` the held modes lasted past ``T_REFI`` (write leveling
5,428 cycles, MPR 4,324, VrefDQ training 6,447), the block issued 65
refreshes, no refresh came in a held mode, and the longest gap between
refreshes while the block owned the bus was 7,117 cycles against nine
``T_REFI`` (28,080). The controller model checked its first command after
every release against the block's last REF, PRE, MRS, WR and RD.

The drift test trains, then programs ``TRACK_INTERVAL`` 10,000 and leaves the
other tracking registers at their reset values. Every lane's read DQS timing
then drifts by one tap per 40,000 cycles (even lanes up, odd lanes down) for
480,000 cycles. We compare the codes with the truth in every cycle outside a
window, and again after each window. Probe codes inside a window are not
compared. The worst deviation was 2 taps over 48 windows, none skipped. The
tracking probes use each bit's own offset, half its trained read window, so a
bit with a wide eye follows as closely as one with a narrow eye. A run at the
reset ``TRACK_INTERVAL`` of 40,000 ended 11 taps behind, because with a
hysteresis of 2 tracking cannot move one tap per interval.

The other tests of the group check the following cases.

===============================  ===================================================================
Test                             Case and figures
===============================  ===================================================================
``top_train_jobs``,              Commands 1, 2 and 3 one at a time, each result against the truth.
``top_train_jobs_corner``        In the corner run lane 0's read eyes and gate open at tap 0 and the
                                 last lane's read eyes at the last tap, and 16 flagged windows were
                                 centered from their clipped bounds.
``top_train_write_eye``,         Commands 1 to 4 with 16 bursts per point. The corner run
``top_train_write_eye_corner``   uses one burst per point and checks the flagged write eyes.
``top_track_grant_withheld``,    The controller withholds every tracking grant, or raises it in the
``top_track_grant_at_bound``     cycle the request falls. 10 requests in 40,000 cycles, all skipped
                                 and counted in ``TRACK_SKIP_COUNT``, no code change, and the
                                 controller's longest refresh gap was 3,138 and 3,180 cycles
                                 (``T_REFI`` 3,120). Grants then resume without further skips.
``top_refresh_hold_overrun``     ``T_REFI`` 200, ``REF_OWED_LIMIT`` 15 and ``RETRY_LIMIT`` 0 during
                                 the read gate. The ninth owed refresh raised one REFRESH error, MR3
                                 was restored and the job ended failed with reason 4. The longest
                                 gap was 1,842 cycles (nine ``T_REFI`` is 1,800) and the block paid
                                 26 refreshes before it released. The job then passes at ``T_REFI``
                                 3,120.
``top_update_apply``,            Three rounds of command 7 with random lane enables. Enabled lanes
``top_update_apply_ecc_off``     took their codes, others and every per-bit code kept theirs, and
                                 lane codes changed only inside the update windows (at most 90
                                 cycles).
===============================  ===================================================================

In ``top_refresh_hold_overrun`` the PHY model accepts one code change while
MPR reads wait for their captures, because the restore after the error may
land there. The model cannot tell that restore from a setting write that
breaks the capture interlock.

Each of these tests takes 1 to 11 seconds of wall time with the simulator, the
drift test being the longest.

Resets and meeting requests
---------------------------

``reset_each`` takes the block into four situations and applies each reset
alone in every one of them: controller traffic with the block idle, a
leveling sweep inside its training window, a tracking probe inside its
tracking window, and a patch load stopped halfway through the image. Each
reset is asserted and released between clock edges at a random point of the
cycle and held for 30 to 40 cycles. A last case applies both resets together
inside a training window. ``+RESET_KIND=block``, ``phy`` or ``both`` runs one
kind only, and ``top_reset_phy`` and ``top_reset_both`` are those runs.

While a reset is asserted the test checks the outputs that the Resets section
names (``pready_o``, both requests and ``irq_o`` low, commands passed through)
and the codes at the PHY. Under ``rst_ni`` the codes must equal the committed
ones from the third edge on, which inside a window means the restore of the
trial codes. Under ``phy_rst_ni`` they must be 0 at once. In the middle of the
reset the test forces a capture and both acknowledges for two cycles, and
afterwards no capture error and no window may appear. The first APB access
starts on the fourth edge after a block reset is released and on the sixth
after a PHY reset, and must finish without wait states. Half the cases start
with a write and half with a read. The test then reads a set of registers
back at their reset values, programs the block again and runs command 6. The
patch case loads, verifies and swaps the whole patch after the reset.

A reset inside a window returns the bus with the DRAM in a training mode. The
test stands in for the controller's reinitialization by setting the rank
model's mode registers back, and the PHY model drops the captures that were
outstanding at the reset. Controller commands are counted from the
assertion to 300 cycles after the release, because the controller can sit out
its own tRFC across a reset.

The ``meet_`` tests cover the table of the Where requests meet section. The
writes that must meet a microcode read walk one cycle at a time across it, in
a fresh run per step, because the cycle of the read cannot be seen at the
ports.

==========================  ===================================================================
Test                        Stimulus and check
==========================  ===================================================================
``meet_param_read``         ``PARAM11`` rewritten 2 to 120 cycles after ``CMD`` = 7. Lane 0 takes
                            exactly the old or the new word, and the sweep splits at one cycle.
``meet_cmd_read``           ``CMD`` = 0x99 written 2 to 40 cycles after ``CMD`` = 6. The
                            unsupported command always runs last, command 6 runs only when the
                            second write came after the read, and the sweep splits at one cycle.
``meet_result_drain``       A lane's leveling word polled back to back during three leveling
                            jobs against new ground truth. Every read is the word before the
                            job or the job's own, never the old one after the new one.
``meet_cmd_during_job``     ``CMD`` = 6 written in the middle of leveling. Leveling ends as done
                            with correct results, and command 6 ends after it.
``meet_track_during_job``   Tracking ticks every 4,000 cycles during leveling. No tracking
                            request inside the job, and one within 400 cycles of its release.
``meet_abort_idle``         ``CTRL.ABORT`` with no job. Failed job 0 with reason 5, one ABORT
                            error logged, no checker or fallback cause, command 6 runs after.
``meet_abort_swap``         ``CTRL.ABORT`` walked across the swap of a verified patch. The swap
                            completes and the abort is reported as above in every step.
``meet_irq_clear``          W1C of JOB_DONE walked across the cycle in which command 6 sets it.
                            The run with no dip of ``irq_o`` must lie between the one-cycle dip
                            and the first run that ends clear.
``dfi_violation``           A controller command inside the leveling window. DFI_ERR and
                            ``ERR_COUNT[10]`` are raised, the window is released and the retry
                            ends as done with correct results. ``+VIOLATE_EVERY`` repeats the
                            violation until the job fails with reason 4, and ``+VIOLATE_HALT``
                            halts on the second error after the release.
==========================  ===================================================================

Note that only ``meet_irq_clear`` pins the meeting cycle itself, through the
length of the dip of ``irq_o``. The other sweeps show that a read returns one
complete value and that there is a single boundary, but not on which side of
the boundary the cycle of the read lies.

Every interrupt cause is raised at the top level in ``irq_causes``, which then
checks that ``irq_o`` follows ``IRQ_ENABLE`` for it and that a write of 1
clears it, except PATCH_FALLBACK.

===  ==================  ======================================================================
Bit  Cause               How ``irq_causes`` raises it, and other tests that raise it
===  ==================  ======================================================================
0    JOB_DONE            Command 6. Also ``apb_map`` and ``meet_irq_clear``.
1    JOB_FAILED          Unsupported command 0x99. Also ``meet_abort_idle``.
2    FATAL               A capture error at ``ERR_LIMIT`` = 1. Also ``dfi_violation`` with
                         ``+VIOLATE_HALT``.
3    CHECKER             ``CFC_TIMEOUT`` = 45, below the longest leveling block.
4    PATCH_VERIFIED      A good patch. Also the patch and swap tests.
5    PATCH_REJECTED      A patch with a wrong CRC. Also ``patch_reject``.
6    PATCH_SWAPPED       The good patch, then one with a higher version. Also
                         ``meet_abort_swap``.
7    PATCH_FALLBACK      Not raised here. ``patch_mid_bad_offset``, ``patch_mid_bad_signature``
                         and ``patch_bad_exit`` raise it.
8    TRACK_SKIP          The controller withholds the tracking grant.
9    REF_OWED            Leveling with ``T_REFI`` = 400 and ``REF_OWED_LIMIT`` = 2.
10   CAPTURE_ERR         A capture forced while no command is outstanding.
11   DFI_ERR             A controller command inside the leveling window.
===  ==================  ======================================================================

In builds without the patch manager the three patch causes are skipped.

Builds
------

Every top-level test runs in the default build. The builds without the
overlay (``PatchEnable`` = 0), without the ECC lane (``EccEnable`` = 0) and
without both have their own lines in ``dv/tests/testlist``, with the suffixes
``_nopatch``, ``_noecc`` and ``_bare``. A build runs every test that makes
sense in it, and the table lists the ones it leaves out.

==========================  ===========================  ==================================================
Test                        Not run in                   Reason
==========================  ===========================  ==================================================
``patch_wl_whole``,         ``_nopatch``, ``_bare``      They load a patch image, and the patch window
``patch_wl_mid``,                                        refuses every write in these builds.
``patch_reject``,
``swap_*``,
``patch_protected``,
``patch_mid_bad_*``,
``patch_bad_exit``,
``meet_abort_swap``
``release_then_wait``,      ``_nopatch``, ``_bare``      They run their microcode from a patch image.
``release_order``,
``wb_overflow``
``train_*``, ``track_*``,   ``_nopatch``, ``_noecc``,    Long runs. What depends on the build is the lane
``refresh_hold_overrun``,   ``_bare``                    count and the mask, which ``wl_basic``,
``update_apply``                                         ``train_full_ecc_off`` and ``update_apply_ecc_off``
                                                         of the default list cover.
``wl_basic_corner``,        ``_nopatch``, ``_noecc``,    The corner truth and the owed-refresh path do not
``wl_refresh_owed``         ``_bare``                    depend on the build.
``dfi_violation`` with      ``_nopatch``, ``_noecc``,    The halt path does not depend on the build.
``+VIOLATE_HALT``           ``_bare``
``reset_in_track``          ``_nopatch``, ``_noecc``,    A known issue in the default build. The
                            ``_bare``                    ``reset_each`` lines of every build reset the
                                                         block inside a tracking window.
==========================  ===========================  ==================================================

In the builds without the ECC lane, the leveling tests that check the result
RAM against the reference model run with ``+TLM_WAIVE_LANE_WORDS``, because of
the known issue of the lane words (see the known issues). ``apb_map`` runs in
all four builds and checks that the registers of the missing lane and the
patch window behave as the Register map section says.

The 156 tests of both lists were run with the runner of ``make test``, from
the random start, on the microcode of ``make ucode``: 154 passed and 2 failed
as listed known issues (``top_wl_lane_words`` and
``top_swap_back_to_back_track``). The reduced builds add no known issue of
their own.
