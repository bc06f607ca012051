Catalpa-PTS verification
========================

Coverage
--------

``make coverage`` builds every testbench of ``dv/unit/testlist`` (and of
``dv/tests/testlist`` once that list exists) under Verilator with line and
branch coverage and the RTL's cover properties
(``--coverage-line --coverage-user``, assertions on, C++ at ``-O0``). It runs
every test of the lists with its seed and parameters, merges the data of the
passing runs with ``verilator_coverage`` and prints a table per RTL file.
``dv/coverage/run_coverage.py`` does the runs and ``dv/coverage/report.py``
the table. The target fails when a testbench does not build, a test fails, a
data line cannot be parsed, lines or branches of the RTL as a whole are below
90%, a cover point was never hit or an exclusion matches nothing.

We count a point once per source location, summed over every instance and
run, so a module that is used in several testbenches gets the union. A census
build of ``cpt_top`` is elaborated and stopped at time zero, and its points are
added with no hits, so RTL that no test reaches still counts against the
total. A line is hit when every block that contains it was entered. A branch
is one arm of an ``if`` or of a ``?:``.

The flops start at zero in these runs. Several testbenches set their reset low
in the declaration, which gives no falling edge at time zero, so with random
start values the asynchronous resets would only act at the first clock edge.
Under random start values ``ctx_unit`` stops on ``WbNoOverflow`` at time 5 and
``seq_unit`` reports a request during reset at time 1, before the first clock
edge.

Exclusions are listed in ``dv/coverage/exclusions``, one per line with its
reason, and the report prints how many points each one removed.

=======================  ========  ===========================================
File                     Selector  Reason
=======================  ========  ===========================================
``rtl/cpt_ucode_rom.sv`` ``case``  One case item per ROM word of the table the
                                   assembler writes. The assembler's tests
                                   check the table against its image.
=======================  ========  ===========================================

Measured with ``make coverage`` on the unit test list (18 tests, the
top-level list does not exist yet):

===================  ==================  ==================
Scope                Lines               Branches
===================  ==================  ==================
RTL total            1440 / 1576 (91.4%) 717 / 738 (97.2%)
``cpt_ctx.sv``       21 / 39 (53.8%)     28 / 28 (100%)
``cpt_seq_decode``   105 / 179 (58.7%)   38 / 46 (82.6%)
``cpt_pat_prbs``     6 / 14 (42.9%)      4 / 4 (100%)
``cpt_top.sv``       0 / 11 (0%)         none
===================  ==================  ==================

Of the 50 cover properties, 46 were hit. ``AbortMidTrack_C``
(``cpt_edge_point``), ``MoveDown_C`` (``cpt_edge_track``), ``Full_C``
(``cpt_pat_queue``) and ``EventInClearCycle`` (``cpt_seq_exec``) were not, so
the target fails. The top-level testbench was not part of the run. The
parameter sets are those of the unit list, and the census covers the default
build (``PatchEnable`` = 1, ``EccEnable`` = 1) only, so generate branches of
the other builds count only where a unit test builds them.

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

============  =====================================================  =========================
Harness       Property                                               Unit assertions
============  =====================================================  =========================
``wbuf``      Every committed write-buffer entry leaves exactly      ``WbDrainWhenDue``,
              once, in order, with its kind, address and data, one  ``WbEntryKept``
              per cycle while any is committed. An error drops
              exactly the uncommitted entries, and no entry leaves
              before its checkpoint. The fill never passes 16.
``dce_win``   The block owns the command port only while its         ``OwnOnlyAfterAck``,
              PHY-master request and the controller's ack are high   ``PendingBoundLive``,
              (given a controller that raises an ack only on a
              request and holds it while the request is up).
              A request rises only with both acks low and is held    ``ExpireDone``
              until its ack or the bound. ``win_done`` follows a
              request within bound + 1 cycles.
``pat_queue`` At four entries, captures pop the descriptors in       ``ErrDiscardsAll_A``,
              order, each exactly once, and a push is refused only   ``PopInOrder_A``
              when full without a pop. The time-out fires exactly
              when the head has waited past the limit. After an
              error every descriptor still due is discarded.
``cfc_sig``   The signature stack depth follows calls, returns and   ``PushClears``,
              vectors. A return restores the (Sreg, Areg) pair of    ``PopRestores``
              its call, and overflow, underflow and a depth that
              differs from the sequencer's raise the stack error.
``patch``     The active overlay bank is never written and serves    ``NoBankWriteLocked``,
              fetches only. The active CAM bank keeps its entries.   ``HeaderFrozenLocked``,
              While the shadow is locked no bank, CAM or header      ``SwapAtSafePoint``,
              write lands. A swap happens only at a safe point.      ``ActiveBankKept``
============  =====================================================  =========================

The unit assertions state the same rules in the terms of each unit and run in
every simulation. The harnesses read the RTL with ``SYNTHESIS`` defined, which
removes the concurrent assertions, and use immediate assertions instead.

Measured with ``make formal`` (five harnesses, ten tasks, four at a time):

============  ==========  =============  ===========
Harness       Prove       Cover depth    Status
============  ==========  =============  ===========
``wbuf``      k = 8       24             PASS
``dce_win``   k = 8       24             PASS
``pat_queue`` k = 8       24             PASS
``cfc_sig``   k = 8       24             PASS
``patch``     k = 8       48             PASS
============  ==========  =============  ===========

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
