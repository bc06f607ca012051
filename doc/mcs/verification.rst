Scheduler verification
======================

The scheduler is verified from its specification (``doc/mcs/interface.rst``)
with module-based SystemVerilog testbenches, two Murphi models of its
ordering rules, a table of planted faults, and one integration run in front
of Catalpa-PTS. The top-level tests and their models were written from the
specification and the top's ports, without reading the units' RTL. Where the
design and the specification disagreed, the specification decided which one
was changed.

Top-level testbench
-------------------

``dv/mcs/tb/tb_mcs.sv`` places ``cpt_mcs_top`` between three models and
picks a test with ``+TEST=name`` from ``dv/mcs/tests/``.

============================  ==============================================================
Component                     What it does
============================  ==============================================================
``cpt_mcs_host_bfm``          Drives host requests with random gaps, takes responses with
                              random backpressure, checks the channel rules, and hands every
                              acceptance and response to the reference model. It can hold
                              both readies low for stretches and then requires every channel
                              that owed a response to raise valid within each stretch
``cpt_mcs_dv_pkg``            The transaction-level reference model: memory as the DRAM holds
                              it (beats with check bytes, from its own copy of the ECC table),
                              merges, fills, poison, decode errors; predicts every response.
                              It sees every write burst the rank stores and places an ECC
                              injection on the burst that leaves first
``cpt_mcs_dfi_phy``           DFI PHY and DDR4 rank: decodes every phase, checks bank state and
                              every timing in DRAM clocks, write data and read enable timing,
                              refresh intervals, power-up order, windows (deselect, no data,
                              timings for a PHY command on phase 0 of the acknowledge cycle);
                              stores bursts with check bytes; returns read data on any phase;
                              flips bits, drops, delays and invents bursts, and can pick the
                              read to lose or delay from the spacing of the read commands;
                              places another address's burst and a read's own burst at chosen
                              phases of that read's window;
                              drives PHY-master and update requests, and on request issues an
                              ACT and its PRE from the acknowledge cycle on
``cpt_mcs_apb_bfm``           APB master and the DRAM initialization through the firmware queue
``tb_mcs``                    A second timing monitor in controller cycles, reset and window
                              checks, a response log by id, a cycle watchdog
============================  ==============================================================

Each test prints ``TEST PASSED`` or fails with ``$error``; targets are printed
as ``FIGURE name value target`` lines, and a missed target fails its test.
Every test runs from random initial state of the RTL (``make test`` starts the
RTL in two states from values drawn from the test's seed).

=========================================  =========================================================
Tests (``dv/mcs/testlist``)                What they check
=========================================  =========================================================
``mcs_init_fwq``, ``mcs_write_read``       Initialization by the firmware queue, the precharge-all
                                           first, writes and reads with stored check bytes
``mcs_reg_map``, ``mcs_decode_err``        Register reset values and access rules, decode errors
``mcs_order_*``                            Forward, dependent read after a fill, merges, a write
                                           after a read, chains of mixed requests to one address,
                                           a merge against a pick in the same cycle
``mcs_s1_*``, ``mcs_s3_*``, ``mcs_s4_*``,  The review cases of ``doc/mcs/design_review.rst``
``mcs_s5_*``, ``mcs_m4_*``, ``mcs_m5_*``,
``mcs_s2_*``, ``mcs_m1_*``
``mcs_ecc_*``                              Every single-bit error of every bit of every beat, every
                                           double-bit error, injection, the logs and counts
``mcs_rand_*``, ``mcs_host_stall``         Random traffic with heavy collisions, full queues and
                                           slots, backpressure, each address map and read phase;
                                           both readies held low for 600-cycle stretches
``mcs_reset_*``                            Resets in mid-traffic, in a firmware job and in a window;
                                           an APB access and a host request in the first cycle
``mcs_ref_*``, ``mcs_win_*``,              Refresh accounting idle and loaded, REFRESH_LATE,
``mcs_scrub_meet``, ``mcs_fwq_traffic``    WIN_LIMIT, windows against traffic and each other,
                                           each kind of window requested at credits -8, -7, 0,
                                           REF_URGENT and eight owed with the rank's own count
                                           checked against the credit (``mcs_win_credit_*``),
                                           scrubs against host traffic, firmware jobs under traffic
``mcs_ack_gap_*``                          The PHY-master acknowledge at ``ROW_PHASE`` 0 and 3, types
                                           0 and 3, each after a PRE, PREA, REF, MRS, ZQCS, ZQCL,
                                           write and read: at least the register plus one cycle from
                                           the last command of each kind, and a PHY ACT on phase 0 of
                                           the acknowledge cycle checked by the rank model
``mcs_rd_slack_*``                         A burst lost, or late past its window, for a read followed
                                           as closely as the block allows by another (``RD_SLACK`` 1 to 3,
                                           ``RD_LATENCY`` 8 to 27), six times a run under back-to-back
                                           reads and fills. Every read is answered once with its own
                                           data or time-out, the victim with time-out and the reads
                                           after the recovery with their data. ``RD_TIMEOUTS``, the
                                           cause and the DRAM contents are checked too. The ``_0``
                                           lines are controls at ``RD_SLACK`` 0
``mcs_rd_spurious_window_*``               A burst of another address and the read's own burst, both in
                                           one read's window (``RD_SLACK`` 1 to 3). The other burst
                                           starts on every phase of every window cycle but the last, and
                                           the own burst right behind it, in a later cycle or on phase 3
                                           of the last one. Two cases send the own burst first. The read
                                           must get ``RspTimeout``, ``RD_TIMEOUTS`` must rise by one and
                                           ``RD_SPURIOUS`` be raised (``RD_TIMEOUT`` not), and the next
                                           reads must return their data. One case has three reads in
                                           flight behind the victim, which must get their data or
                                           time-out. As controls, the own burst alone on a late phase of
                                           the last or the due cycle is answered ``RspOkay`` with its
                                           data and raises nothing. ``_3_l23`` runs at ``RD_LATENCY``
                                           23, ``RDEN_DELAY`` 22 and ``RD_TIMEOUT`` 35, and ``_0`` runs
                                           the controls alone
``mcs_fig_*``                              The targets below
=========================================  =========================================================

Unit testbenches
----------------

The hardest units have their own testbenches in ``dv/mcs/unit/``, listed in
``dv/mcs/unit/testlist``: intake and queues together (random traffic on few
addresses against a small model of the ordering rules, and the message
model's cases), the picker (a behavioural queue and bank model, every timing,
first-ready first-come, drains, urgency, slots, and one case per mask that
the pipeline model needs), the bank unit (260,000 cycles of random legal
traffic under 13 timing sets), the maintenance unit, the DFI read path (every
start phase, due windows, lost, late and spurious bursts, two bursts starting
in one window), ECC, registers, response slots and the scrubber. The reference model, the host model and the
PHY model have self-tests of their own against stand-ins.

Protocol models
---------------

``make model`` runs the message model and the pipeline model with rumur
(installed from the distribution by the target). Their sizes, what they leave
out and what they found are in the specification's section on them. The
message model ended with no error after 1.6 million states in 50 s, and the
pipeline model after 15 million states in about two minutes, both on eight
threads (``make model``). The message model checks progress as an invariant
(the block can always take a step while it holds anything), not as a rumur
liveness property, whose proof did not finish at this size.

Proofs
------

``make formal`` runs five SymbiYosys harnesses of the scheduler beside
Catalpa-PTS's, each a ``prove`` task by k-induction and a ``cover`` task that
shows the harness reaches the states the properties are about. The DFI
harness also has a bounded ``window`` task, described below. A task that
ends undecided or by time-out (900 s) fails the target. Every proved property
is also a concurrent assertion in its unit, so the simulator checks it in
every test. Each harness states its assumptions and reductions in its
header, and ``doc/known_issues.rst`` lists what they leave out.

=====================  =======================================================  ======  ======
Harness                What is proved                                           Prove   Cover
                                                                                depth   depth
=====================  =======================================================  ======  ======
``formal/mcs_pick``    One column and one row command a cycle, each from its    6       12
                       own entry; no bank in two consecutive cycles; the
                       direction turnaround (tWTR_S/L, tRTW), tCCD_S/L,
                       tRRD_S/L and tFAW in cycles; nothing under the hold or
                       in the cycle after a maintenance command; host reads
                       only with a free slot; read commands of every kind more
                       than ``RD_SLACK`` cycles apart
``formal/mcs_dfi``     The in-flight tag queue never overflows or pops when     8       36
                       empty, a burst pairs only inside its head's due
                       window, and at ``RD_SLACK`` 0 every answer is the
                       oldest unanswered tag
``formal/mcs_queue``   No dependency on an issued entry, no write while its     4       20
                       fill is in flight, write entries free and take their
                       data in issue order, issues and retires in chain order
                       (no read ahead of an older write to its address, no
                       write ahead of an older read), merges into the youngest
                       entry only
``formal/mcs_ecc``     Every single-bit error of every beat corrected to the    5       6
                       encoded data, every double-bit error uncorrectable,
                       clean beats unchanged, poison uncorrectable
``formal/mcs_ref``     The refresh credit within -8 to 9 and moved only by      8       48
                       ticks and paid refreshes; REF, MRS and ZQ only with
                       every bank closed; the PHY-master acknowledge first
                       high at least T + 1 cycles of ``dfi_cmd_o`` after the
                       command that each bank timing T covers; a training
                       acknowledge only at a credit from -7 to 0; ticks
                       dropped only in a training window
=====================  =======================================================  ======  ======

Each harness was checked against faults planted in a copy of its unit (a
missing timing term or mask in the picker, a shifted head pointer in the DFI
unit, a dependency on a picked write and a fill-time release in the queue,
the two -8 guards in the maintenance unit), and each of those proofs failed.

The DFI harness's ``window`` task checks the read window rule at the ports.
It is a bounded check, not a proof. The solver picks one read, and the
harness counts the first beats that land in that read's window and keeps the
data of the first one. The read may be answered with data only when exactly
one first beat arrived, only with that burst's data, and only in the cycle
after ``due + RD_SLACK`` (a cycle later when the tail arrives after the
window). A single whole burst with no resynchronization must be answered
then. A time-out answer needs a resynchronization, and a second first beat in
the window raises the spurious event and ``resync_o`` in the next cycle. The
task also checks the answer order at every ``RD_SLACK``. It runs 20 cycles
from reset at ``RD_LATENCY`` 4 and ``RD_SLACK`` 0 to 3, which at ``RD_SLACK``
3 covers three reads in a row, each with its window and answer, and the start
of a resynchronization. It assumes the picker's read spacing, which
``formal/mcs_pick`` proves. On the unit as it was before answers were held,
the task fails at step 7, where a read is answered inside its own window.
PDR did not close the window rule in 15 minutes, and k-induction did not
close the order of dues that the answer order needs above ``RD_SLACK`` 0, so
the ``prove`` task proves the answer order at ``RD_SLACK`` 0 only.

Planted faults
--------------

``dv/mcs/mutants/mutants.tsv`` holds 47 one-line faults. 34 were drawn with
``shuf`` across the ten units, at least three in each, and 13 were placed by
hand in the DFI unit to put back the read answer that left before its window
had closed, with its nearest variants. ``dv/mcs/mutants/README.rst`` says how.
These are deliberate test bugs, applied to a copy of ``rtl/`` by
``make mutants`` and run against each row's unit test, and the rows of every
unit run in CI. A row that survives its test needs a new test or an
equivalence proof. ``make mutant-proofs``, which ``make mutants`` runs first,
keeps those proofs: a SymbiYosys miter of the unit against the row applied to
a copy, proved for every output and every cycle from reset. Waivers without a
proof are limited to two, and none is used.

==========================================  =============================================
Result (``make mutants``)                   Rows
==========================================  =============================================
Killed by the row's test                    42
Proved equivalent (``make mutant-proofs``)  5 (M06 ref, M13 ecc, M29 queue, M32 picker,
                                            M36 resp)
Waived                                      0
==========================================  =============================================

M06, M13 and M29 change the reset value of a register whose first value out
of reset never reaches an output. M32 and M36 change lint sinks that drive
nothing.

CI must fit in 180 CPU-minutes on two cores. The first three times below
were measured around the commands of ``make mutants`` with ``MUTANT_JOBS=3``,
on a machine shared with other runs. The rows placed by hand later were timed
on their own, with ``dv/mutants/run_mutants.py --jobs 2`` on a copy of each
table that holds only them. That comes to about 9.8 CPU-minutes in all, of
which 9.0 for the scheduler, mostly in its proofs.

==========================================  ===========  ============  ==========
Part of ``make mutants``                    Wall         User          System
==========================================  ===========  ============  ==========
Scheduler proofs (5 rows)                   212 s        474 s         8 s
Scheduler rows M01 to M38 (34 rows)         16 s         42 s          6 s
Catalpa-PTS rows M01 to M32 (30 rows)       13 s         35 s          5 s
Scheduler rows M39 to M51 (13 rows)         4 s          9 s           1 s
Catalpa-PTS rows M33 and M34 (2 rows)       3 s          8 s           1 s
==========================================  ===========  ============  ==========

Integration with Catalpa-PTS
----------------------------

``dv/integ/`` places the scheduler in front of Catalpa-PTS: its command port
drives Catalpa-PTS's controller port and it grants Catalpa-PTS's windows.
Catalpa-PTS's own PHY and rank models, with their ``HostData`` and
``ZqCalibration`` parameters set, carry the scheduler's bursts and take its
ZQ calibration. The bursts pass through the trained and tracked per-bit
delays, so data survives only if the training is right (``integ_mistrain``
puts one lane's gate outside its window and sees the reference model fail).
Initial training runs first, then the scheduler's DRAM initialization, then
host traffic checked by the reference model while Catalpa-PTS tracks drift
and activates a patch. Neither block's RTL depends on the other.

Measured results
----------------

Measured by ``make test`` with DDR4-3200 timings at the reset values, a PHY
read latency of 16 cycles and a host that takes every response at once. Each
throughput figure is taken over at least 20,000 requests.

=====================================================  ==============  ==========================
Figure                                                 Target          Measured (test)
=====================================================  ==============  ==========================
Sequential reads, streaming map, refresh on            ≥ 85% of bus    95.1% (``mcs_fig_stream``)
Sequential writes, streaming map, refresh on           ≥ 80%           96.4% (``mcs_fig_stream``)
Uniform random reads                                   ≥ 40%           41.1% (``mcs_fig_rand_read``)
Random mix, two reads to a write, one write in four    ≥ 30%           32.1% (``mcs_fig_rand_mix``)
partial
Added latency of an idle read, row miss                ≤ 10 cycles     8 (``mcs_fig_idle_latency``)
Added latency of an idle read, row hit                 ≤ 8 cycles      8 (``mcs_fig_idle_latency``)
A miss behind a row-hit stream, two misses             ≤ 320 cycles    290 (``mcs_s2_two_misses``)
A miss behind a row-hit stream, four misses            ≤ 320 cycles    328, missed
                                                                       (``mcs_s2_four_misses``)
Refresh over 1,007 tREFI: issued − (ticks − change     0, ≤ 8, ≤ 8     0, 4 owed, 8 pulled in
of credit), most owed, most pulled in                                  (``mcs_fig_refresh``)
Single-bit errors corrected, every bit of every beat   all             320 of 320 (``mcs_ecc_single``)
Double-bit errors detected, every pair of every beat   all             6,240 of 6,240
                                                                       (``mcs_ecc_double``)
Integration: trained centers under drift               ≤ 2 taps        2 (``integ_drift``)
Integration: longest update window                     < 200 cycles    190 (``integ_drift``)
Integration: requests checked, none corrupted          all             226,873 (``integ_drift``)
=====================================================  ==============  ==========================

Coverage
--------

``make coverage`` runs both scheduler lists under Verilator beside
Catalpa-PTS's, with the same scripts, data merge and report
(``doc/verification.rst``). The report counts ``rtl/mcs/`` apart from the
rest of ``rtl/`` and fails the target when the scheduler's lines or branches
are below 90% or one of its cover points (the ``CPT_MCS_COVER`` properties;
the scheduler testbenches have none of their own) was never hit. A census
build of ``cpt_mcs_top`` adds, unhit, the points that no test reaches.

The figures below come from the coverage data of one clean ``.ci/run``,
with the runs that the skip list leaves in:

==========================  =====================  =====================
File                        Lines                  Branches
==========================  =====================  =====================
``cpt_mcs_bank.sv``         42 / 42                84 / 84
``cpt_mcs_dfi.sv``          112 / 112              70 / 70
``cpt_mcs_ecc.sv``          29 / 29                34 / 34
``cpt_mcs_ecc_dec.sv``      13 / 13                2 / 2
``cpt_mcs_ecc_enc.sv``      11 / 11                2 / 2
``cpt_mcs_intake.sv``       105 / 105              50 / 50
``cpt_mcs_pick.sv``         166 / 166              46 / 46
``cpt_mcs_queue.sv``        100 / 100              50 / 50
``cpt_mcs_ref.sv``          127 / 130              76 / 78
``cpt_mcs_regs.sv``         249 / 249              32 / 32
``cpt_mcs_resp.sv``         39 / 39                50 / 50
``cpt_mcs_rf_1r1w.sv``      1 / 1                  4 / 4
``cpt_mcs_rst_sync.sv``     1 / 1                  2 / 2
``cpt_mcs_scrub.sv``        29 / 29                20 / 20
``cpt_mcs_top.sv``          16 / 16                0 / 0
Scheduler total             1040 / 1043 (99.7%)    522 / 524 (99.6%)
==========================  =====================  =====================

All 54 cover points were hit. The maintenance unit keeps the only holes
(``doc/known_issues.rst``): a refresh paid at the credit floor, a sequence
that finds CKE low outside a PHY-master window, a window refresh that is not
yet fresh, and the state machine's default arm.

Three holes were closed. The scrubber's walk offer tested ``SCRUB_EN``,
which is always set there (no retry or CE request is left to have made the
tick), so the test was removed. The DFI unit test now also resynchronizes
with ``RD_TIMEOUT`` at 0, and the maintenance unit test pushes into the full
firmware queue, which the registers never do (``CoverPushWhenFull``).

Four exclusions remain in ``dv/coverage/exclusions``. Lines are those of the
files as measured, so an edit above them must move them.

=======================  ==========  ====================================================
File                     Lines       Reason
=======================  ==========  ====================================================
``cpt_mcs_resp.sv``      66, 70-72   Bare ``return`` arms of ``dec_status``. Verilator
                                     counts no block whose only statement is a return,
                                     while the arm around them counts every burst.
                                     ``mcs_resp_unit`` checks every status.
``cpt_mcs_pick.sv``      612         The issue arm of ``since_step``, a bare ``return``
                                     taken by every command.
``cpt_mcs_ref.sv``       751         The issue arm of ``since_next`` in the acknowledge
                                     check, a bare ``return`` taken by every command.
``cpt_mcs_dfi.sv``       615         The collision flag behind ``WrLineSlotFree``, set
                                     only when that assertion fails.
=======================  ==========  ====================================================

Of the scheduler lists, ``make coverage`` runs 26 tests (``dv/coverage/skip``
gives each left-out test its reason, and lines added after the drawing run
too). We drew the list with
``dv/coverage/redundant.py``, which reads the data of a coverage run and drops,
dearest first, every run whose points the runs that stay still hit, and a
whole testbench when none of its runs is needed. Its verdict holds for the RTL
and the seeds of that run, so after an RTL change that leaves a point unhit
the list must be drawn again. The three model self-tests build no scheduler
RTL. ``mcs_fig_refresh`` is left out for its cost (stopped unfinished after
13 CPU-minutes), so whether it adds a point was not measured.
``mcs_reset_first_cycle`` fails under Verilator only and is listed as a known
issue. The two known failures would not be merged anyway. On the RTL of the
figures below, the three ``mcs_rand_map_*`` runs that stay add no point
either (50 CPU-seconds together). We keep them as a margin against the next
RTL change.

The runner prints the CPU seconds (user and system, with every child) of each
build and run and their total. Measured on eight shared cores with three jobs
and one build at a time:

=============================================  ===========  ========
Scheduler lists under ``make coverage``        CPU minutes  Wall
=============================================  ===========  ========
Every test but ``mcs_fig_refresh``, no skips   40.0         29 min (1)
With the skip list                             15.9         9.9 min
=============================================  ===========  ========

The first row is 22.8 CPU-minutes of builds and 17.2 of runs, and its wall
time (1) includes the stopped run of ``mcs_fig_refresh``. The second is 14.2
CPU-minutes of builds and 1.8 of runs, so the builds now dominate.

Before the first figure, the top-level testbench's C++ was 362 MB, because
Verilator copied the register-name function into every APB transfer of every
test. A metacomment keeps one copy, and the build fell to 6 CPU-minutes
(74 MB). The ECC unit testbench got the same for its reference check (from
3.5 to 2.2 CPU-minutes). We measured ``-O1`` against ``-O0`` on the top-level
testbench: its build took 1,835 CPU-seconds instead of 371, while its runs
were 1.5 to 1.9 times faster, which saved 46 of the 111 CPU-seconds of its
kept runs, so the builds stay at ``-O0``.

Outside CI
----------

``make synth-mcs``, ``make pnr-mcs``, ``make equiv-mcs``, ``make gls-mcs``
and ``make model`` run outside CI (``doc/mcs/signoff.rst`` gives the commit of
their last run), and so does ``make regress`` with its soaks and extra seeds.
