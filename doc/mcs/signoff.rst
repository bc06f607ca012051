Scheduler sign-off
==================

The scheduler (``cpt_mcs_top``) is taken from RTL to GDS on ASAP7 at 400 MHz
as one block, in the same way as Catalpa-PTS (``doc/signoff.rst``). Synthesis
writes a netlist at the slow corner with ``CPT_MCS_ASAP7_MACROS`` defined, so
the response array maps onto six ``fakeregfile_32x46`` macros. The stock
OpenROAD-flow-scripts flow then places, routes and finishes that netlist under
the router, from ``syn/mcs/config.mk``. We time the routed design at both
corners, prove both netlists equal to the RTL and run the synthesized netlist
in the simulator from X. ``tools/README.rst`` names the tool behind each step.

Targets
-------

None of these targets is part of the per-landing CI. Each writes below
``$(BUILD)``, so ``make BUILD=build/NAME ...`` keeps a run apart from others.

========================  ========================================================
Target                    What it runs
========================  ========================================================
``make synth-mcs``        Synthesis at the slow corner and timing of the netlist
                          (setup on an ideal clock, hold at the fast corner
                          without wires)
``make pnr-mcs``          ``make synth-mcs``, then the flow up to the final GDS,
                          then ``syn/route_check.tcl`` on the routed database
                          and ``syn/pnr_report.py`` on the reports
``make equiv-mcs``        The synthesized and the routed netlist against the RTL,
                          each as one flat proof (run ``make pnr-mcs`` first;
                          ``make -j2`` runs the two at once)
``make equiv-diff-mcs``   A copy of the synthesized netlist with one gate changed
                          against the RTL, which must be found different
``make gls-mcs``          ``make synth-mcs``, then the tests of
                          ``dv/mcs/gls/testlist`` on the synthesized netlist
========================  ========================================================

Constraints
-----------

``syn/mcs/cpt_mcs_top.sdc`` serves both synthesis and layout. It has one clock
of 2,500 ps on ``clk_i``. Every other port has a maximum delay of 40% of the
period (1,000 ps) and a minimum of 100 ps outside the block, so a port path
has 1,500 ps inside. ``rst_ni`` is asynchronous and only clears the two-flop
reset synchronizer, so paths from it are false. The first flop of the
synchronizer samples a constant, which leaves no endpoint untimed.

Synthesis
---------

Setup is timed at the slow corner on an ideal clock with wires estimated by
fan-out, and hold at the fast corner without wires.

The first synthesis run missed setup by 295 ps. The picker's column and row
commands are formed late in their cycle, and the bank unit, the queue's counts
and the register counters all computed from them in the same cycle. We fixed
that in the RTL: the bank unit forms every candidate timer value and ready
flag from its registers and lets the issue select among them, the queue counts
its entries from the registered state, the register block registers its event
inputs once, the response unit frees a slot the cycle after the host takes
it, and the scrubber checks its range on the register.

After the refresh-credit fix and the new assertions, the same flow missed
setup by 64.4 ps at 95 endpoints, all in the queue's write data array. Intake
picks the entry of an allocation or a merge late in its stage 2, and that
choice fanned out to the byte enables of all sixteen write entries in the same
cycle. The queue now registers the host bytes, their mask and the entry, and
writes them into the array in the next cycle. The two readers of the array,
the read forward toward intake and the write data toward the DFI unit, take
the registered bytes over the array's in that cycle, so the ports behave as
before. A fill in that cycle writes only bytes outside the host mask, which an
assertion checks. This costs 304 flops.

The maintenance unit times the PHY-master acknowledge from a run of the bank
unit's ``quiet_o`` over cycles that issue nothing. It reads that condition
from ``fresh_q``, a flop of its own, because a load on ``hold_q`` lengthened
the path from ``hold_q`` through the picker into ``quiet_o``. The picker's
read spacing adds only a mask flop to stage 2. The DFI unit holds a paired
read answer in its output register and decides the release from two flops
of its own, so no DFI endpoint is among the 200 worst. The worst path runs
from the firmware queue's count through the hold into a performance counter
of the register block, with 95.7 ps to spare. Small RTL changes elsewhere
move this figure by tens of picoseconds either way, because synthesis trades
slack for area against its own layout estimate.

Layout
------

The floorplan is set by utilisation (45%, density 0.60) on a square core. The
flow places the six macros along the right side of the core with a 2 µm halo,
unturned or mirrored, and the platform's macro grid connects their M4 power
pins to the M5 stripes. The floorplan hooks are those of Catalpa-PTS
(``syn/floorplan_pre.tcl`` and ``syn/floorplan_post.tcl``). Recovery and
removal are cut for the floorplan step only, because the reset nets are
unbuffered until placement, and every later step times them. Both corners use
the one-corner library of the macro, so the macro's own timing is the same at
WC and BC.

``syn/route_check.tcl`` reads the final database with the flow's extracted
parasitics and final SDC and writes its reports to
``$(BUILD)/pnr_mcs/signoff``. These are the same as for Catalpa-PTS, without
the port-to-port path, which the scheduler does not have.
``syn/pnr_report.py`` runs with
``--design cpt_mcs_top --port-path none --macros 6 --unconstrained none``. It
fails on a missing report or an unread line, on negative setup, hold,
recovery or removal slack at either corner, on a design-rule violation of the
router or of the final check, on a wiring fault, an unrouted design or an
antenna violation, on a slew, capacitance or fan-out violation, on a register
clear or preset driven by logic, on any untimed endpoint and on a macro count
other than six.

Every clear and preset of the routed design comes from
``u_rst_sync.sync_q[1]``, from a tie cell or from the ``rst_ni`` port, through
buffers and inverters only.

Equivalence
-----------

Each proof compares the netlist with a flat reference written from the RTL
with the same define, with the register-file macros as boxes of the same pins
in both designs and the synthesis stages as hints. The settings are those of
Catalpa-PTS. Registers may be merged or moved, an unknown value of the
reference must match any value, and the rule that pairs each register that
drives a clear with one of the RTL is off. The block reset comes out of the
last synchronizer flop and drives some 10,700 clears, so glitches on clears
are not looked for by the proofs, and the structural check of
``make pnr-mcs`` stands in for that. Only a proof passes. A difference, a
time-out or any other end fails the target.

The reference is written from the RTL as it stands when the proof starts, so
``make equiv-mcs`` must run on the RTL that ``make synth-mcs`` read. A netlist
of an older RTL does not end as a clean difference. One such run ended
INCONCLUSIVE (exit 2) with ``no relation between the registers was found``.

``make equiv-diff-mcs`` turns the inverter that drives ``prdata_o[3]`` behind
its flop into a buffer in a copy of the synthesized netlist. Swapping two
input pins, as ``make equiv-diff`` does, would change nothing on a one-input
cell. The check passes only on a verdict of difference.

Measured figures
----------------

Every figure below comes from one run of each target on an export of commit
9638bc1, which holds the release's RTL, so that no change in progress in the
work tree could reach the runs. Slack is in ps. The targets are those of the block: one
400 MHz clock at the ASAP7 slow corner, met with the response array on
macros, and a layout that is routed and clean.

=================================================  ==========  =========================  ==========================
Figure                                             Target      Measured                   Measured by
=================================================  ==========  =========================  ==========================
Setup, slow corner, ideal clock                    ≥ 0         +95.7                      ``make synth-mcs``
Setup with estimated layout wires                  ≥ 0         +8.8                       ``make synth-mcs``
Hold, fast corner, ideal clock, no wires           ≥ 0         +11.5                      ``make synth-mcs``
Cells, area after synthesis                        —           111,667 cells,             ``make synth-mcs``
                                                               16,820.3 µm², of which
                                                               six macros 494.5 µm²
Flops, latches                                     —           18,165, 0                  ``make synth-mcs``
Setup, slow corner (WC), routed                    ≥ 0         +291.1                     ``make pnr-mcs``
Hold, slow corner (WC), routed                     ≥ 0         +59.4                      ``make pnr-mcs``
Setup, fast corner (BC), routed                    ≥ 0         +955.8                     ``make pnr-mcs``
Hold, fast corner (BC), routed                     ≥ 0         +18.8                      ``make pnr-mcs``
Recovery and removal, WC                           ≥ 0         +1,329.0 and +126.0        ``make pnr-mcs``
Recovery and removal, BC                           ≥ 0         +1,892.9 and +56.0         ``make pnr-mcs``
Design-rule violations (router, final check)       0           0 and 0                    ``make pnr-mcs``
Unrouted nets, wiring faults, antenna              0           0                          ``make pnr-mcs``
Macros placed                                      6           6                          ``make pnr-mcs``
Cells and area after layout                        —           136,490 standard cells     ``make pnr-mcs``
                                                               (18,171.9 µm²),
                                                               612.9 µm² of macros,
                                                               die 39,209.5 µm²
Utilisation                                        —           50.0%                      ``make pnr-mcs``
Synthesized netlist against RTL                    equivalent  equivalent                 ``make equiv-mcs``
Routed netlist against RTL                         equivalent  equivalent                 ``make equiv-mcs``
Netlist with one gate changed against RTL          different   not equivalent, a witness  ``make equiv-diff-mcs``
                                                               of one frame at
                                                               ``prdata_o[3]``, the
                                                               changed cell named
=================================================  ==========  =========================  ==========================

The cell count after layout has the tap, tie and buffer cells of the flow and
leaves out the fill cells. The macro area after layout is the footprint of the
LEF, and the one after synthesis is the area of the library. Layout gains
slack over synthesis because the flow repairs timing with real wires. The
worst routed setup path at WC ends at the maintenance unit's ``u_ref.hold_q``,
and the worst hold path at BC ends at a write data pin of a response array
macro.

On a shared machine with four cores for the layout and two threads for each
proof, ``make pnr-mcs`` took about 12 minutes with synthesis, the two proofs
of ``make -j2 equiv-mcs`` about 3 minutes together and
``make equiv-diff-mcs`` 524 s. An earlier changed-netlist check, on a heavily
loaded machine, took 1,783 s of the checker's 1,800 s budget.

Gate-level runs
---------------

``make gls-mcs`` runs ``make synth-mcs`` and then every test of
``dv/mcs/gls/testlist`` on its netlist. The list holds each line of
``dv/mcs/testlist`` with ``START=x``, except that ``mcs_fig_refresh`` counts
100 tREFI instead of 1,000 (3.1 million cycles would take about an hour
alone). ``dv/mcs/gls/cpt_mcs_top.sv`` gives the netlist (renamed
``cpt_mcs_top_netlist``) the ports of the RTL top, so ``tb_mcs`` and all of
its checks run unchanged. The netlist has the packed struct ports
(``req_i``, ``rsp_o``, ``ack_o``, ``dfi_cmd_o`` and the DFI data) as flat
vectors of the same width, and these connect to the structs directly. The
cell models run without timing, and every flop starts at X.
``MCS_GLS_NETLIST`` can name another netlist, such as the routed one.

The PDK has no simulation model of ``fakeregfile_32x46``, so
``dv/mcs/gls/fakeregfile_32x46.sv`` models it behind the pins of its LEF and
Liberty views. It behaves as the register file wrapper's behavioral array
does. A word comes out on the edge after ``ren_in``, the read data turns
unknown after an edge without a read, and a word read on the edge it is
written comes back unknown. An unknown enable or address spoils everything it
could reach. ``wmask_in`` is honoured bit by bit, although the wrapper ties it
high. Only tests that fill the response slots read the macros: a copy of the
model that inverts its read data made ``mcs_rand_collide`` and
``mcs_s1_slot_exhaust`` fail at gate level, while ``mcs_write_read`` and
``mcs_ecc_inject`` still passed with it.

``dv/mcs/gls/cpt_mcs_gls_xcheck.sv`` is bound to the shell. From the first
fall of ``rst_ni`` it checks on every rising clock edge, in reset and out of
it, that these outputs are known: ``pready_o``, ``pslverr_o``, ``irq_o``,
``req_ready_o``, ``rsp_valid_o``, ``ack_valid_o``, ``dfi_phymstr_ack_o``,
``dfi_phyupd_ack_o``, ``dfi_wrdata_en_o``, ``dfi_rddata_en_o`` and every
field of ``dfi_cmd_o``. Data is left to the testbench's reference model.
``make gls-mcs`` prints the check's line for each test. It fails unless every
test passes or fails as a listed known issue, and every check reports known
outputs on a nonzero count of edges and unknown ones on none.

=================================================  ==========================  ======================================
Figure                                             Measured                    Measured by
=================================================  ==========================  ======================================
Gate-level tests passed from X                     84 of 85, and               ``make gls-mcs``
                                                   ``mcs_s2_four_misses``
                                                   fails as it does on the
                                                   RTL (known issue)
Control outputs known from the first reset         on 2,570,840 edges, and     ``make gls-mcs``
                                                   unknown on none
Testbench lines that differ from the RTL's         none in 85 tests (counts,   ``make gls-mcs``, and the RTL
                                                   figures, notes with         run of the same lines
                                                   cycle numbers)
Wall time, four jobs                               432 s, with the netlist     ``make -o synth-mcs gls-mcs``
                                                   of ``make pnr-mcs``
=================================================  ==========================  ======================================

The run took the netlist that ``make pnr-mcs`` synthesized at commit 9638bc1,
with the testbench of commit 5d13563. The RTL run for the comparison took the
same list with ``dv/mcs/tb/tb.f`` and the same seeds, and the lines of the
testbench, the PHY model and the host model matched in all 85 tests. The
routed netlist, run the same way with ``MCS_GLS_NETLIST``, gave the same
results: 84 of 85 and the known failure, the same count of edges with every
control output known, and the same testbench lines in all 85 tests (354 s).

Not run
-------

* The platform's KLayout deck has not been run on the GDS. The final
  design-rule check counts by the router's rules only.
* The changed-netlist check runs on the synthesized netlist only, not on the
  routed one.
* The control rule of the equivalence checker was not tried on the scheduler.
