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
failure excepted), a data line cannot be parsed, lines or branches of either
block's RTL are below 90%, a cover point was never hit or an exclusion matches
nothing. The two blocks are counted and gated apart: ``rtl/mcs/`` is the
scheduler's (``doc/mcs/verification.rst``), the rest of ``rtl/`` is
Catalpa-PTS's. The cover points are the cover properties of the RTL and those
of the top-level testbench's checkers.

We count a point once per source location, summed over every instance and run,
so a module that is used in several testbenches gets the union. Census builds
of ``cpt_top`` and ``cpt_mcs_top`` are elaborated and stopped at time zero, and
their points are added with no hits, so RTL that no test reaches still counts
against the total. A line is hit when every block that contains it was entered.
A branch is one arm of an ``if`` or of a ``?:``. ``dv/coverage/coverage.vlt``
switches the line and branch counters off in the testbench code, which keeps
them out of the build.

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

``dv/coverage/skip`` names the tests that ``make test`` runs and
``make coverage`` leaves out, each with its reason. Nearly all add no line,
branch or cover point to the runs that stay. ``dv/coverage/redundant.py``
drew them from one full run of both lists: it drops, dearest first, every
run whose points the other runs still hit, and a whole testbench when none of
its runs is needed. We kept ``top_train_full`` so that the default build
stays under coverage. Of Catalpa-PTS's 197 runs, 18 stay, among them
``fault_clean`` and one drift test, and the builds without the overlay are
left out whole. The drawing holds for the RTL and seeds of that run, so an
RTL change that leaves a point unhit needs a new drawing.

The runner prints the CPU time (user and system, with every child) of each
build and run and the total. Before the drawing, with every run of both
lists but the two fault-campaign seeds of ``make regress``,
``make coverage`` took 133.6 CPU-minutes within ``.ci/run`` on eight cores,
15 of them for ``fault_campaign`` alone. With the skip list it took 61.0
CPU-minutes (47.2 of builds and 13.8 of runs) and 678 s of builds and runs
within a clean ``.ci/run`` on eight cores, with the same figures: 97.9% of
lines and 98.5% of branches for Catalpa-PTS, 99.4% and 99.6% for the
scheduler, and every cover point of both hit. The test lines added after the
drawing raise that to 87.0 CPU-minutes (44.9 of builds and 42.1 of runs) and
760 s, with 97.9% and 98.5% for Catalpa-PTS, 99.7% and 99.6% for the
scheduler, and every cover point hit (70 and 54). The builds are compiled at ``-O0``
because ``-O1`` made the scheduler's top-level build five times dearer for
runs less than twice as fast.

===================  ===================  ==================
Scope                Lines                Branches
===================  ===================  ==================
RTL total            1635 / 1670 (97.9%)  770 / 782 (98.5%)
===================  ===================  ==================

All 70 cover points were hit: the cover properties of the RTL and the two
of the top-level checkers (``MstrWindowCover``, ``UpdWindowCover``). Of the
seven missed in an earlier run, ``GrantAtBound`` of ``cpt_dce_win`` comes
from ``dce_unit`` and the ``top_wl_grant_last_cycle`` lines, ``Expired`` from
``dce_unit`` and the grant-withholding and ``irq_causes`` tests,
``RequestWaitsForRelease`` from the ``top_meet_track_during_job`` lines and
``EventInClearCycle`` of the sequencer from ``fault_clean`` and
``fault_campaign``. ``Full_C`` and
``PushAsLastPops_C`` of the descriptor queue come from a directed case of the
pattern and edge unit test, which fills the queue to its 32 entries and then
issues a read in the cycle the only queued one is captured. ``MoveDown_C`` of
the tracking engine comes from the same test, whose per-bit tracking run now
moves the read eyes down. No test of the lists is a known failure, so every
run is merged.

The census covers the default build (``PatchEnable`` = 1, ``EccEnable`` = 1)
only, so generate branches of the other builds count only where a test builds
them.

Initial state
-------------

Every run starts its flops from random values or from unknown values, with
assertions on. The
testbenches declare their resets released and assert them in the update region
of time zero, so every asynchronous reset sees a falling edge, whatever a
simulator does at time zero.

==================  ===============================================================
Run                 Start
==================  ===============================================================
``make test``       The RTL modules of the test's file list run in two states from
                    values drawn from the test's seed, and the testbench runs in
                    four states. The options are ``SIM_START`` and ``SIM_PART`` of
                    ``tools/tools.mk``. Lines with ``START=x`` (seven unit tests
                    and nine top-level tests, named ``_x``) run in four states
                    from unknown values instead.
``make coverage``   Every variable without an initial value, in the RTL and in the
                    testbench, starts at a random value drawn from the test's seed
                    (``+verilator+rand+reset+2``).
``make mutants``    Four states, every flop unknown until its reset.
``make formal``     Every register from reset.
==================  ===============================================================

In the two-state part of a ``make test`` run no value is unknown, so
``$isunknown`` checks and the ``_KNOWN`` assertions of the RTL cannot fail
there. The ``_x`` lines and the four-state runs of ``make mutants`` still see
them. Note that the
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
SymbiYosys, four at a time, and prints one row per task. Any status other than
PASS (FAIL, ERROR, UNKNOWN or a time-out) fails the target. Each harness
instantiates one unit, constrains its inputs to what the surrounding units can
drive, and checks the unit against a small reference model written from the
design description. A ``prove`` task is k-induction at depth 8, so a pass holds
for every trace from reset. The harness also asserts invariants that tie the
unit's state to the model, because the induction needs them. A ``bmc`` task is
a bounded check from reset and holds only for traces up to its depth. The
``cover`` task shows that the interesting cases are reachable, so the proofs
are not vacuous.

The harnesses read the RTL with ``SYNTHESIS`` defined, which removes the
concurrent assertions, and state each property as an immediate assertion.
The unit assertions in the last column state the same rules as concurrent
SVA in the terms of each unit, and they run in every simulation.

==============  ====================================================================  ==============================
Harness         Property                                                              Unit assertions
==============  ====================================================================  ==============================
``wbuf``        Every committed write-buffer entry leaves exactly once, in order,     ``WbDrainWhenDue``,
                with its kind, address and data, one per cycle while any is           ``WbDrainStep``,
                committed. An error drops exactly the uncommitted entries, no entry   ``WbEntryKept``,
                leaves before its checkpoint, and the fill never passes 16.           ``WbDropToCommit``
``dce_win``     The block owns the command port only while its PHY-master request     ``OwnOnlyWhenGranted``,
                and the controller's ack are high (given a controller that raises     ``OwnOnlyAfterAck``,
                an ack only on a request and holds it while the request is up). A     ``ReqRisesOnlyAfterAckLow``,
                request rises only with both acks low and is held until its ack or    ``ReqHeldUntilAckOrBound``,
                the bound. ``win_done`` follows a request within bound + 1 cycles.    ``PendingBoundLive``,
                A request that arrives in the cycle of an error is dropped.           ``BoundCountsDown``,
                                                                                      ``ExpireDone``,
                                                                                      ``ErrorStartsNoRequest``
``dce_rel``     The PHY-side command port carries the controller's commands while     ``MuxFollowsOwnership``,
                the block does not own the bus and only the engine's while it does,   ``MuxEngineWhenOwned``,
                and no engine command, pulse or descriptor leaves without             ``EngineOnlyOwned``,
                ownership. The command queue keeps order and loses or duplicates      ``PushToEmptyIsHead``,
                no request. A release goes out only from the head of the queue,       ``HeadHeldUntilPop``,
                with every owed refresh paid, the hold clear, every bank closed, no   ``ReleaseAtHeadOnly``,
                command in the issue pipeline, no burst outstanding, the codes        ``ReleaseBehindQueue``,
                committed, no error and at least SETTLE cycles of stable codes. The   ``ReleaseSettled``,
                settings are frozen while a release is queued, no code changes in     ``FrozenWhileQueued``,
                the cycle after the release or outside a granted window.              ``NoChangeAtRelease``,
                                                                                      ``NoChangeOutsideWindow``
``dce_rel``     Bounded progress: a release at the head of a granted window with      ``ReleaseProgress``
                the codes committed goes out within 1 + 2 + 9 (T + 1) + 2 (T + 1)
                + SETTLE + 3 + 4 cycles, T being the largest timing (36 cycles
                at T = 1).
``pat_queue``   At four entries, captures pop the descriptors in order, each          ``ErrDiscardsAll_A``,
                exactly once, and a push is refused only when full without a pop.     ``PopInOrder_A``
                The time-out fires exactly when the head has waited past the
                limit. After an error every descriptor still due is discarded.
``cfc_sig``     The signature stack depth follows calls, returns and vectors. A       ``PushClears``,
                return restores the (Sreg, Areg) pair of its call, and overflow,      ``PopRestores``
                underflow and a depth that differs from the sequencer's raise the
                stack error.
``patch``       The active overlay bank is never written and serves fetches only.     ``ActiveBankNeverWritten``,
                The active CAM bank keeps its entries. While the shadow is locked     ``NoBankWriteLocked``,
                no bank, CAM or header write lands. A swap happens only at a safe     ``HeaderFrozenLocked``,
                point.                                                                ``SwapAtSafePoint``
==============  ====================================================================  ==============================

The ``dce_rel`` harness runs the whole command engine against a controller
that keeps the DFI rules, requesters whose groups have at most two bursts, one
error pulse at a time, captures that arrive within three cycles of their
command and a model of the context guard. The guard model lands a setting
write only in a granted window that is not frozen, shows it as a code change
one cycle later and changes the codes again at the restore after an error if
they were dirty. The timing registers are at most 3 cycles, ``T_REFI`` is at
least 48 and ``SETTLE`` at most 8 in the proof, and at most 1 and 4 in the
progress check. Its depth of 48 cycles covers every release that stands at
the head by cycle 12, and a release gate that never opens fails it (a
deliberate deadlock in the gate fails at cycle 41). The progress count holds
while the codes are dirty, because only the microcode's checkpoint clears
them. The unit assertion ``ReleaseProgress`` counts only the cycles in which
no refresh is owed and starts again at every refresh, because at a short
``T_REFI`` refreshes keep falling due while the debt is paid back (as in
``top_refresh_hold_overrun`` and ``top_release_long_rfc_*``), and it bounds
the rest by the timing registers, SETTLE and ``CAPTURE_TIMEOUT``.

Measured with ``make formal`` (six harnesses, thirteen tasks, four at a time):

=============  ==========  =============  ===========  ===========
Harness        Prove       Bounded check  Cover depth  Status
=============  ==========  =============  ===========  ===========
``wbuf``       k = 8       none           24           PASS
``dce_win``    k = 8       none           24           PASS
``dce_rel``    k = 8       depth 48       24           PASS
``pat_queue``  k = 8       none           24           PASS
``cfc_sig``    k = 8       none           24           PASS
``patch``      k = 8       none           48           PASS
=============  ==========  =============  ===========  ===========

The whole target took about 1 minute 50 seconds on four parallel tasks. The
``dce_rel`` bounded check takes about 110 seconds of that, the ``pat_queue``
proof about 65 and the ``patch`` cover about 60, because a swap needs a full
verification pass of at least 44 cycles.

Note that the harnesses name internal registers of their units for the
induction invariants, so a rename inside a unit breaks its harness. The
descriptor queue is proved at four entries and the other units at their
shipped sizes. The engine's proofs hold at the small timings above, and its
release progress only up to the bounded depth. The timing counters themselves,
the DDR4 spacing of the engine's commands and the refresh schedule are
checked in simulation only (``dce_unit`` and the controller model of the
top-level testbench). Not proved at all are the read path of the write buffer,
CRC and verification of the patch manager, the live and committed settings of
the context guard, the sequencer and the checker's block FSM. The freeze is
proved for the engine's side of the settings port, and the guard's side
(``LiveHeldWhileFrozen``, ``EdgeHeldWhileFrozen``, ``LiveHeldOutsideWindow``)
is checked in simulation. The base case of the ``patch`` proof is eight
cycles, which does not reach a locked shadow, so a fault there shows up as
UNKNOWN rather than as a counterexample. The target still fails on it.

Fault injection
---------------

The fault campaign measures how well the control-flow checker catches
single-bit upsets in the sequencer, in plain and in patched jobs. Its
testbench, ``dv/fault/tb_cpt_fault.sv``, holds ``cpt_seq``, ``cpt_cfc`` and the
redirect CAM ``cpt_patch_cam``, connected as in ``cpt_top``. Behavioral
memories serve the ROM and overlay ports with one cycle of read latency. The
other units are deterministic stubs: unit registers answer with fixed data in
the next cycle, the command port drops ready in a fixed pattern, a window
request is answered after a fixed delay (every fourth one refused in some
schedules), sweeps and groups end after fixed delays, and the command, tick and
refresh-owed events come on a fixed schedule. The result RAM is modeled as far
as recovery needs it. A result write waits for the next checkpoint, an error
drops the writes not yet committed, and a read returns the youngest write to
its address. Since nothing in the bench depends on chance once a schedule is
drawn, a run with an upset is cycle for cycle the same as the run without it
until the upset takes effect.

The patch manager is not in the bench, so the bench does its part. While the
block is held in reset it writes the patch's 16 entries into the shadow bank of
the CAM and makes that bank the active one, and a patched run starts with
redirects on, as after a swap. When the checker raises a control-flow error
(class 1 to 8) while ``in_patched_o`` is set, the bench turns redirects off from
the next cycle, which is the fallback the specification asks of the patch
manager.

Programs and patches
~~~~~~~~~~~~~~~~~~~~

Two kinds of program run in the bench. The ROM image of ``make ucode`` runs
one command from its idle loop (codes 1 to 5 and 7, and code 6 followed by
one tracking tick), and the run ends when the sequencer is back in the idle
wait. ``dv/fault/gen_programs.py`` writes 48 random programs (generator seed
0x5EED), assembles each with ``ucode/cpt_asm.py`` at ROM addresses and packs
them into ``build/ucode/fault``. They hold straight-line ALU, unit-register and
result-RAM work, if and if-else branches on flags and group results, counted
loops up to two deep, calls two deep, timer and event waits, window requests
with groups, and sweeps. Such a run ends at its HALT, which has a block of its
own, so that the signature check of that block commits the final status. The
recovery routine of a random program writes a failed status and starts the
program again, so that a retried run can be followed to its end as a ROM job
can.

Every random program also gets a patch, which the same assembler builds
against it. The generator gives each program hook blocks of straight-line
work, two of them at the top level of its main routine, and starts every
subroutine with a block of its own. The patch replaces one top-level hook
whole with overlay code that calls an overlay routine, enters the other hook
after a random number of its body words (a mid-block redirect), and replaces
the entry block of one subroutine, so that a CALL from the ROM lands in the
overlay. Its overlay code is drawn as the program's is, without loops. The ROM
jobs take the patch ``dv/tests/cases/fault_wl_patch.s``. It replaces the entry
and the sweep setup of the leveling routine, calls an overlay routine for the
taps, and enters the result block after two body words. It runs with commands
1 (leveling) and 5 (full training, which starts with leveling).

The campaign draws its images in rounds of six: two ROM jobs, two random
programs, one patched random program and one patched leveling job. Every run
draws its own stub schedule from the seed given in ``+FAULT_SEED``.

``CFC_TIMEOUT`` is programmed to the longest block of the image and its patch,
as the assembler reports it, plus 32 cycles. That gives 86 cycles for the ROM
(``LongestBlock`` of 54) and 44 to 47 cycles for the random programs.
``WAIT_LIMIT`` is programmed to 2,048 cycles (``+WAIT_LIMIT`` changes it),
because no event wait of the stubs lasts more than a few hundred cycles. The
clean runs show that this raises no false error.

Upsets
~~~~~~

Each upset flips one bit for one cycle. The testbench forces the flipped value
in the second half of the cycle and releases it before the next edge. A
register keeps the forced value until its next update, so this acts exactly
like an upset of the flop. The memory data and the CAM result are nets, so
their force is held through the next rising edge instead. The first seven
sites are the target population of the specification (the program counter,
the call stack and the fetched words, with the overlay and the redirect). The
other four show what the method does not cover.

==================  =====================================  ================================  =================
Site                Signal                                 Cycle drawn from                  Bits
==================  =====================================  ================================  =================
PC                  ``u_seq.u_fetch.fetch_pc_q``           The whole run                     12
Call stack          ``u_seq.u_exec.u_stack.entries_q``     Cycles with a live entry          12 of a live entry
ROM word            ROM data port of the sequencer         The whole run                     32
PC in overlay       ``u_seq.u_fetch.fetch_pc_q``           Cycles with an overlay address    12
Overlay word        Overlay data port of the sequencer     Cycles that return overlay data   32
CAM redirect        ``cam_result_i`` of the sequencer      Cycles in which the fetch         34 of the taken
                                                           register takes a redirect         candidate
CAM no hit          ``cam_result_i`` of the sequencer      Other cycles in which the fetch   Hit bit of the
                                                           register takes a ROM address      taken candidate
Signature register  ``u_cfc.u_sig.sreg_q``                 The whole run                     16
Loop counters       ``u_seq.u_exec.loops_q``               The whole run                     4 × 16
Registers           ``u_seq.u_rf.regs_q``                  The whole run                     16 × 32
Wait timer          ``u_seq.u_exec.timer_q``               Cycles with the timer running     24
==================  =====================================  ================================  =================

A CAM result has a hit bit, a 9-bit overlay offset, an 8-bit block offset
and a 16-bit source signature. Both CAM sites are drawn in patched runs only.
A set hit bit on a candidate that has no entry sends the fetch to overlay
offset 0, because the other fields of such a result are 0.

The assertions of ``cpt_cfc_sig`` report an upset of ``sreg_q`` themselves,
and ``LoopOneTracksCount`` of ``cpt_seq_exec`` reports an upset of a loop
counter, so the assertions of these two instances are switched off during the
runs with an upset there.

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
  timeout by one cycle. A later detection counts as a miss.
* A run with no detection is watched for 16,384 cycles past the divergence,
  so that a late detection can be told from a miss.
* After every detection the sequencer must raise ``cfc_exec.vector`` and its
  next handed word must be the recovery vector (0x004).
* An upset of the signature register changes no fetched word. We count it as
  effective when the next block event after it reads the register (a SIGD,
  which forms s, or a CALL, which pushes it), or when it is detected. Its
  latency is taken from the upset.
* An escape is filed by the first header or block-end word on the wrong path
  (for example "CALL of another block"). A run that stops handing words is a
  stall or hang, and a CAM upset of the hit bit is a dropped redirect.

In a patched run every detection is followed further. When the error is a
control-flow class and the run had fetched from the overlay before it, with no
job end between, the redirects must be off in the next cycle. They must stay on
when the run had not fetched from the overlay. The retried job must then reach
its end (the idle wait, held for 16 cycles, or the HALT) with no further error,
with no overlay fetch after a fallback, and with the final committed status
of the clean run. Two cases are counted and listed instead of checked. When the
committed progress record holds no job code at the error, the ROM's recovery
returns to idle and no retry is due. When the wrong path committed a record of
another job before the error, the retry runs that job.

Results
~~~~~~~

Two tests of ``dv/tests/testlist`` run under ``make test`` and ``make top``,
and two more under ``make regress``. ``fault_clean`` runs 1,000 programs with no upset and passes when none raises
an error and each finishes. It ran 279 ROM jobs and 721 random programs, 403
of the runs patched, in 1,492,087 cycles, and each patched run fetched from
the overlay. ``fault_campaign``, ``fault_campaign_seed2`` and
``fault_campaign_seed3`` run the campaign with seeds 1, 2 and 3, the last
two in ``make regress`` (``dv/regress/testlist``). Each draws 36
images and injects 12 upsets per site into each, where the site has a cycle
to offer. Its fault-free runs are clean runs too. Each seed passes only when
at least 95% of its target upsets that alter control flow are detected within
the bound, every check of recovery, fallback and retry holds, and a patched
run fell back at least once. The clean runs take 10 to 20 seconds in the
simulator and each seed one to one and a half minutes.

Measured with ``make test`` and ``make regress`` (the three campaign tests
summed, ROM identifier 0x25E1B0B3, with the block-end tags and the event wait
bound in the checker):

==================  ========  =====  =======  ========  ====  ======  ======  ===========
Site                Injected  Held   Altered  In bound  Late  Missed  Rate    Worst in
                                                                              bound
==================  ========  =====  =======  ========  ====  ======  ======  ===========
PC                  1,296     401    1,142    1,139     0     3       99.7%   49
Call stack          1,224     405    1,224    1,224     0     0       100%    2
ROM word            1,296     427    682      682       0     0       100%    1
PC in overlay       432       123    344      344       0     0       100%    14
Overlay word        432       106    229      229       0     0       100%    1
CAM redirect        432       0      83       74        0     9       89.2%   2
CAM no hit          432       0      366      363       1     2       99.2%   2
Target population   5,544     1,462  4,070    4,055     1     14      99.6%   49
==================  ========  =====  =======  ========  ====  ======  ======  ===========

"Held" counts upsets injected in a cycle in which the sequencer was waiting or
stalled. Latencies are in cycles. The seeds on their own gave these figures
for the target population:

====  ===========================  =======  ========  ====  ======  =====
Seed  Test                         Altered  In bound  Late  Missed  Rate
====  ===========================  =======  ========  ====  ======  =====
1     ``fault_campaign``           1,357    1,352     0     5       99.6%
2     ``fault_campaign_seed2``     1,349    1,345     0     4       99.7%
3     ``fault_campaign_seed3``     1,364    1,358     1     5       99.6%
====  ===========================  =======  ========  ====  ======  =====

The escapes are nine dropped redirects (a flipped hit bit of a taken
redirect, after which the replaced ROM block runs on a legal path) and six
landings on the entry of a block that passes its check (three PC upsets and
three false CAM hits, one of which was caught late). The detections raised
these classes, the late one included:

==================  ==========  =======  =========  =========  ======  =======
Site                ENTER_EXIT  ILLEGAL  BLOCK_LEN  SIGNATURE  PARITY  TIMEOUT
==================  ==========  =======  =========  =========  ======  =======
PC                  585         261      215        78         0       0
Call stack          744         262      0          218        0       0
ROM word            0           0        0          0          682     0
PC in overlay       139         148      42         15         0       0
Overlay word        0           0        0          0          229     0
CAM redirect        43          23       53         8          0       0
CAM no hit          322         0        0          41         0       1
==================  ==========  =======  =========  =========  ======  =======

The CAM redirect row holds 127 errors for 74 detections, because 53 errors at
a taken redirect came without any change of the handed words. A flipped block
offset or source signature of a mid-block redirect does this, because the
checker compares both at the redirect.

Every detection entered the recovery vector. Of the patched runs with an
error in the final run, 2,364 fell back to the ROM, and 2,342 of them retried
their job, which finished there with the clean run's status. The other 106
kept the patch, because the error came before the first overlay fetch or
after the job's end, and 59 of them finished a retry. In 69 runs no job code
was committed at the error. In 51 of these the recovery routine answered the
command as failed job 0 (R17 of the design review). No command was left
without a status and no run committed a record of another job. The bench
fails a run of a ROM job that leaves a taken command with no status. The 108
fault-free runs (36 per seed) raised no error and each finished.

The escapes were measured once with the checker and assembler before the
block-end tags and the event wait bound, and once with them, with the same
testbench and the same upsets (ROM 0xF38C18D3):

=========================================  ===============  ==============
Escape class                               Missed / late    Missed / late
                                           before           after
=========================================  ===============  ==============
Entry of a block that passes               6 / 0            6 / 0
WAITE of another block                     1 / 0            0 / 0
RET of another block                       1 / 0            0 / 0
Other block end of another block           1 / 0            0 / 0
Header word of another block               0 / 1            0 / 0
Redirect dropped, ROM block runs           9 / 0            9 / 0
All escapes                                18 / 1           15 / 0
Rate                                       99.5%            99.6%
=========================================  ===============  ==============

An earlier draw of the campaign (before the CAM no-hit site, 3,614 altered
upsets) had 16 escapes before the tags. A CALL of another block at the same
body position made two of them. It enters another subroutine with cleared
signature registers, so the error showed only at the block after its return,
253 and 447 cycles late. A WAITE of another block made two more, waiting for
an event that came 265 cycles late or never. A wrong CALL and a foreign WAITE
thus accounted for 4 of the 16 escapes, or 0.11% of the upsets that altered
control flow, and in the draw above for 1 of 19. After the tags that earlier
draw had 7 escapes, all of them dropped redirects. In both draws the tag
compare catches every landing on a block end of another block at decode, and
the event wait bound raised no error, because the tag compare comes first.

Two classes remain, and in the present runs (ROM 0x25E1B0B3) they make up
every escape. A PC upset (three) or a false hit (three) that lands on the
entry of a block of the same entry class passes the signature check, as the
microcode document says of jumps within one class, and the run goes on along
legal edges. The three PC upsets flipped bit 3 in random programs. The false
hits all came in patched full-training jobs. In the two that were missed, the
fetch of the entry of ``pay_owed`` (0x13E) went to overlay offset 0 instead.
That is the replacement of the leveling routine's entry, which is a
subroutine entry too. The third raised a TIMEOUT error 2,637 cycles after
the divergence, 270 of them outside waits and stalls. An upset of the
hit bit of a taken redirect (nine) fetches the replaced ROM block, or the rest
of the entered ROM block, which is a legal path with the same signatures, so
no check can see it. The job then finishes with the ROM's code.

The second table shows the sites outside the target population, measured in
the same runs.

==================  ========  =====  =======  ========  ====  ======  ======  =======================================
Site                Injected  Held   Altered  In bound  Late  Missed  Rate    Escape class
==================  ========  =====  =======  ========  ====  ======  ======  =======================================
Signature register  1,296     442    1,104    1,104     0     0       100%    None (worst latency 414 from the upset)
Loop counters       1,296     433    98       0         0     98      0%      Entry of a block that passes (98)
Registers           1,296     422    47       0         0     47      0%      Entry of a block that passes (47)
Wait timer          420       209    55       0         0     55      0%      Stall, no wrong word (55)
==================  ========  =====  =======  ========  ====  ======  ======  =======================================

A flipped loop count or register sends the program down a path that it could
take with other data, through edges that pass every check, so signatures
cannot see it. A flipped bit of the WAITT timer stretches the wait to as much
as 2\ :sup:`24` cycles. The wait is legal, the timeout holds while waiting,
and the event wait bound does not apply to WAITT. Of the 192 upsets of the
signature register that had no effect, 186 were overwritten before use and 6
were never checked before the end. Of its 1,104 detections, 248 were
BLOCK_LEN at the next tagged block end and 856 SIGNATURE.

Limits of the campaign
~~~~~~~~~~~~~~~~~~~~~~

The error inputs of the other units are tied off, and the stubs are not the
real units, so a wait that the real engine would end with an error can hang
in the bench. The patch manager is modeled, not instantiated, so its own
state sees no upsets, and the CAM's entry flops see none either (only its
result). The idle-wait range of the checker is the ROM's in every run, which
the random programs do not test, since they have no idle waits. One seed
runs in ``make test`` and two more in ``make regress``, and the figures depend
on the programs drawn. The testbench also builds under Verilator with
``--binary --timing --assert``, with a warning for each forced register that
it is driven from two processes, and a short campaign of six images passes
there.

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
Full training of five lanes   ``top_train_full`` (16        201,474 cycles from  Met, every result
below 2,000,000 cycles        bursts, capture latency 24,   the ``CMD`` write    within tolerance
                              ``SETTLE`` 8)                 to the interrupt
Same, four lanes              ``top_train_full_ecc_off``    201,129 cycles       Met
Same, one burst per point     ``top_train_full_one_burst``  95,215 cycles        Met
Trained centers within two    ``top_track_drift``           2 taps               Met
taps under drift
Tracking window below 200     ``top_track_drift``           190 cycles (189 in   Met
cycles at latency 24 and                                    ``WIN_LEN_LAST``)
``SETTLE`` 8
============================  ============================  ===================  ========================

Burst k of a training group uses column 8k of ``TRAIN_ROW``, so the 16 reads
of a write-eye point find the 16 bursts that its writes stored. In
``top_train_full`` the held modes lasted past ``T_REFI`` (write leveling
5,479 cycles, MPR 4,324, VrefDQ training 6,447), the block issued 65
refreshes, no refresh came in a held mode, and the longest gap between
refreshes while the block owned the bus was 7,696 cycles against nine
``T_REFI`` (28,080). The controller model checked its first command after
every release against the block's last REF, PRE, MRS, WR and RD.

The drift test trains and leaves the tracking registers at their reset
values (``TRACK_INTERVAL`` 5,000, ``TRACK_HYSTERESIS`` 2). Every lane's read
DQS timing then drifts 8 taps one way and back at one tap per 40,000 cycles
(even lanes up first, odd lanes down first) for 960,000 cycles. We compare
the codes with the truth in every cycle outside a window, and again after
each window. Probe codes inside a window are not compared. The worst
deviation was 2 taps over 192 windows, and the longest window 190 cycles.
``top_track_drift_grant_held`` has the controller grant every second
tracking request only in the last cycle before its bound (96 of 192) and
measured the same, and ``top_track_drift_interval`` (interval 10,000, 480,000
cycles) stayed within 2 taps over 48 windows. The tracking probes use each
bit's own offset, half its trained read window, so a bit with a wide eye
follows as closely as one with a narrow eye. In
``top_track_drift_grant_skipped`` the controller raises every second grant in
the cycle the request falls, so 96 of 192 intervals were skipped, and the
worst deviation was again 2 taps.

The other tests of the group check the following cases.

===============================  ===================================================================
Test                             Case and figures
===============================  ===================================================================
``top_train_jobs``,              Commands 1, 2 and 3 one at a time, each result against the truth.
``top_train_jobs_corner``        In the corner run lane 0's read eyes and gate open at tap 0 and the
                                 last lane's read eyes at the last tap, and 16 flagged windows were
                                 centered from their clipped bounds.
``top_train_jobs_masked``,       Full training of every lane, then commands 1 to 5 each with a
``top_train_jobs_masked_noecc``  random partial lane mask. The reference model checks every job,
                                 and the words of the lanes outside the mask keep their values.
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
``top_release_long_rfc_1`` to    ``T_REFI`` 800 and ``T_RFC`` 600 (1,000 and 750 in ``_1000``), two
``_4``,                          bursts per point, seeds 1 to 4. Full training, then the read eye
``top_release_long_rfc_1000``    and leveling. Each job must end done with its results against the
                                 truth and the reference model, and its window must be released
                                 within the time that eight owed refreshes take to pay at these
                                 timings (20,800 and 25,750 cycles). The rank model's refresh
                                 checks and the RTL assertions stay on.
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
``meet_track_with_cmd``     ``CMD`` written in the cycle of the tracking tick, seen inside the
                            block. The command's job runs first and the pass follows it.
``track_tick_with_cmd``     Command 7 written 0 to 100 cycles ahead of the predicted tracking
                            request, one offset per two intervals, each span against the
                            reference model. Every interval gets its pass, a pass after the
                            command follows its update window within 400 cycles, and the
                            offsets split into one tracking-first and one command-first run.
``sweep_lane_join``         The patch ``lane_join.s`` writes the edge unit's lane mask from
                            ``PARAM15`` after ``SWEEP``, at once and half way through a leveling
                            sweep (or a gate sweep with ``+JOIN=gate``). One lane outside
                            ``PARAM7`` joins and the next lane leaves. The joining lane takes no
                            trial code and its word and code keep their values, the leaving
                            lane finds its new truth, and the next sweep with every lane in
                            ``PARAM7`` finds the joining lane's new truth.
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
``release_setting_race``    A setting write two or one words ahead of the WREL, or one to three
                            words behind it (``+OFFSET``), at the end of command 7 and then of
                            command 1. Ahead, the write lands and the request falls ``SETTLE``
                            or more cycles later. Behind, WINDOW is logged at the MOVW, the
                            write never reaches the port, redirects fall back and the ROM
                            retries the job to done.
``wait_bound``              ``WAIT_LIMIT`` = 64 before commands 1 to 4 and a tracking pass.
                            TIMEOUT at the sweep wait's PC, the limit is set back and the retry
                            ends as done. Kept at 64 with ``RETRY_LIMIT`` = 1, leveling fails
                            with reason 4. Idle waits run 3,000 cycles at a limit of 1. With
                            ``T_REFI`` = 400, leveling gets ``WAIT_LIMIT`` = 1 on the REF_OWED
                            interrupt, and the wait in ``sweep_pause`` runs out.
``block_end_tag``           A patched CALL given the tag of the next block, with its parity
                            fixed. BLOCK_LEN at the CALL, fallback, and the ROM retry is done.
``idle_wait_overlay``       The idle bit set on the WAITE of a patched job end. ILLEGAL at the
                            WAITE, the DONE of that block dropped, and the ROM retry is done.
``cmd_before_record``       The patch ``cmd_lost.s`` replaces the entry of command 1 with a REF
                            outside a window, then with an undefined word, then with a jump
                            tagged for another block. Each time job 0 fails with reason 4 before
                            any record, redirects fall back, and the command written again is
                            done. A capture with no command outstanding gives the same status
                            with no fallback, a lost capture in a tracking pass gives no status,
                            and with ``ERR_LIMIT`` = 3 the count of both reaches the halt.
``track_tick_error``        A capture with no command outstanding, 0 to 48 cycles ahead of the
                            tracking request, one offset per interval. Classed by ERR_LAST's
                            PC: at the idle wait job 0 fails, in the pass there is no status
                            and no window afterwards. The first word of the pass counts with
                            the idle loop, because an error in the cycle of the pass's entry
                            checkpoint wins over it.
``capture_timeout``         Read gate with one MPR read per tap, ``CAPTURE_TIMEOUT`` = 19, 32,
                            61 or 200 (``+CAPTURE_TIMEOUT``) and a PHY latency within it. The
                            PHY model drops the capture of one MPR read, then returns it
                            exactly ``CAPTURE_TIMEOUT`` cycles after its command, then one cycle
                            later. The dropped and the late capture must raise ``irq_o``
                            (CAPTURE_ERR alone enabled) exactly ``CAPTURE_TIMEOUT`` + 4 cycles
                            after the command, and the capture at the bound no error. The
                            dropped one counts one CAPTURE error and the late one two, since it
                            then finds no command outstanding. Each error is followed by a
                            retry in a new window that ends done with correct gate results. At
                            1, below every PHY latency, the first read must raise its error in
                            the cycle that a dropped capture would, and with ``RETRY_LIMIT`` = 1
                            the job fails with reason 4 after at least two capture errors.
``rec_release``             A capture lost in a sweep while refreshes are owed, at 8 bursts per
                            point. Four are owed in the read eye at ``T_REFI`` 800 and ``T_RFC``
                            600 (leveling and gate trained first at the reset timing), and
                            eight in the read gate at the limit, ``T_REFI`` 200 and ``T_RFC``
                            198. ``STATUS`` is read back to back from the command on. With
                            ``ERR_LIMIT`` = 1 every read that shows HALTED must show WIN_HELD
                            0 with the request low, FATAL (enabled alone) must reach ``irq_o``
                            only after the request has fallen, and the job fails with reason
                            6. With ``RETRY_LIMIT`` = 1 and ``ERR_LIMIT`` = 2 the retry's
                            request must rise after the old request has fallen, and the job
                            ends done with correct results. Each case counts one CAPTURE
                            error and at least the owed refreshes between the error and the
                            window end, and the DRAM modes must be restored.
==========================  ===================================================================

The PHY ports do not show how many refreshes are owed, so ``rec_release``
counts them itself. It takes one refresh as due at the grant and one every
``T_REFI`` after it, less the block's REF commands in the window, and counts a
tick only four cycles after its estimated cycle. The PHY model then drops the
capture of the next MPR read, and we withdraw that choice if the debt is paid
before the read comes, which happens when the sweep ends first. The estimate
must read 0 where the window ends, since the release needs nothing owed, and
the test fails otherwise. To get eight owed we raise ``REF_OWED_LIMIT`` to 15,
so that the sweep does not pause at the refresh-owed event, and write 6 back
once the error is seen, so that the retry pauses before the ninth tick. At the
limit the payback of eight takes about 8 × 198 × 200 / 2 = 158,400 cycles.

An APB read may take ``IRQ_STATUS`` in either cycle of its transfer, so in
``capture_timeout`` the reads are only required to agree with ``irq_o``
outside the cycle before its rise and the cycle after.

The microcode cannot place a write in the very cycle of the WREL, so
``release_setting_race`` takes the nearest words on both sides. Each of these
tests also runs the job through the reference model (``dv/tb/cpt_tlm.sv``),
which follows a predicted error through the restore, the dropped buffer
entries and queued MRS writes, the fallback and the recovery routine, and
compares the errors with ``ERR_COUNT`` and ``ERR_LAST``. Where an error meets
a queued release, the model reads from the next MRS on the bus whether the
recovery still owned the window.

In every top-level test the invariants module asserts that no code changes
while no window is granted (``CodesStableWithoutWindow``) and that the codes
have held for ``SETTLE`` cycles, with none changing as it falls, when a
granted request falls (``SettledBeforeRelease``). Both skip the eight edges
after a block reset, which may drop a request one edge after the restore.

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

============================  ===========================  ==================================================
Test                          Not run in                   Reason
============================  ===========================  ==================================================
``patch_wl_whole``,           ``_nopatch``, ``_bare``      They load a patch image, and the patch window
``patch_wl_mid``,                                          refuses every write in these builds.
``patch_reject``,
``swap_*``,
``patch_protected``,
``patch_mid_bad_*``,
``patch_bad_exit``,
``meet_abort_swap``
``release_then_wait``,        ``_nopatch``, ``_bare``      They run their microcode from a patch image.
``release_order``,
``wb_overflow``,
``release_setting_race_*``,
``block_end_tag``,
``idle_wait_overlay``,
``cmd_before_record``
``train_*``, ``track_*``,     ``_nopatch``, ``_noecc``,    Long runs. What depends on the build is the lane
``refresh_hold_overrun``,     ``_bare``                    count and the mask, which ``wl_basic``,
``update_apply``,                                          ``train_full_ecc_off`` and ``update_apply_ecc_off``
``wait_bound``                                             of the default list cover.
``wl_basic_corner``,          ``_nopatch``, ``_noecc``,    The corner truth and the owed-refresh path do not
``wl_refresh_owed``           ``_bare``                    depend on the build.
``dfi_violation`` with        ``_nopatch``, ``_noecc``,    The halt path does not depend on the build.
``+VIOLATE_HALT``             ``_bare``
``reset_in_track``            ``_nopatch``, ``_noecc``,    The ``reset_each`` lines of every build reset
                              ``_bare``                    the block inside a tracking window.
``capture_timeout``,          ``_nopatch``, ``_noecc``,    The capture time-out and the refresh payback
``release_long_rfc``,         ``_bare``                    of a release do not depend on the build.
``rec_release``
============================  ===========================  ==================================================

In the builds without the ECC lane, the reference model checks after every
training job that the words of lane 4, like those of any lane outside the mask,
keep their values. ``apb_map`` runs in
all four builds and checks that the registers of the missing lane and the
patch window behave as the Register map section says.

The 211 tests of both lists (the assembler's tests run before them) were run
with ``make test`` on the microcode of ``make ucode``, the RTL from its random
two-state start and the ``_x`` lines from unknown values: all 211 passed, and
no line is a known failure.
