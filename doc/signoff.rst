Catalpa-PTS sign-off
====================

The full-size build (``PatchEnable=1``, ``EccEnable=1``) is taken from RTL to
GDS on ASAP7 at 400 MHz as one block. Synthesis writes a netlist at the slow
corner, and the stock OpenROAD-flow-scripts flow places, routes and finishes
that netlist under the router, from ``syn/config.mk`` and ``syn/cpt_top.sdc``.
The result RAM and the four overlay bank halves are ``fakeram7_256x32``
macros. We then time the routed design at both corners, prove both netlists
equal to the RTL and run the synthesized netlist in the simulator from X.
``tools/README.rst`` names the tool behind each step.

The design is 79,984 cells after synthesis (``make synth``), and the first full-size run
closed, so no reduced-size or per-unit layout was needed.

Targets
-------

None of these targets is part of the per-landing CI.

===================  =============================================================
Target               What it runs
===================  =============================================================
``make synth``       Synthesis at the slow corner and timing of the netlist (setup
                     on an ideal clock, hold at the fast corner without wires)
``make pnr``         ``make synth``, then the flow up to the final GDS, then
                     ``syn/route_check.tcl`` on the routed database and
                     ``syn/pnr_report.py`` on the reports
``make equiv``       The synthesized and the routed netlist against the RTL, each
                     as one flat proof (run ``make pnr`` first)
``make equiv-diff``  A copy of the synthesized netlist with one gate changed
                     against the RTL, which must be found different
``make gls``         ``make synth``, then the tests of ``dv/gls/testlist`` on the
                     synthesized netlist with the testbench of ``dv/tb``
===================  =============================================================

Layout
------

The floorplan is set by utilisation (45%, density 0.60) with the macros
placed by the flow and a 2 um halo. Before placement the reset nets are
unbuffered, so ``syn/floorplan_pre.tcl`` cuts the recovery and removal checks
for the floorplan step only and ``syn/floorplan_post.tcl`` restores them
before the SDC is written. Every later step, and the sign-off timing, checks
them on the buffered reset tree.

``syn/route_check.tcl`` reads the final database with the flow's extracted
parasitics and final SDC, with propagated clocks, and writes to
``build/pnr/signoff``:

* the wiring check and the routed flag (antenna violations come from the
  router's own report),
* the source of every register clear and preset, followed back through
  buffers and inverters,
* a design-rule check of the final layout, fill included,
* ``check_setup``, for ports without a minimum or maximum delay and for untimed
  endpoints,
* per corner, setup and hold by endpoint, the five worst paths of each,
  recovery and removal, the ``dfi_mc_cmd_i`` to ``dfi_phy_cmd_o`` path and any
  slew, capacitance or fan-out violation.

``syn/pnr_report.py`` fails on a missing report or section and on any line it
cannot read, and then on negative setup, hold, recovery or removal slack at
either corner, on any design-rule violation of the router or of the final
check, on a wiring fault or an antenna violation, on a limit violation, on a clear or preset driven
by logic other than a register, a tie cell or a reset port, and on any
constraint gap other than the one listed below.

Constraints
-----------

Every input and output has a minimum and a maximum delay on ``clk_i``. We give
the logic outside 40% of the period (1,000 ps) as the maximum and 100 ps as
the minimum, so the controller's command phases crossing the ownership mux
have 500 ps. There is one kind of exception. Both reset inputs are
asynchronous to the clock and synchronized inside, so paths from them are
false. This leaves the data pin of the first flop of the block reset
synchronizer untimed, which the report lists.

Equivalence
-----------

Each proof compares the netlist against a flat reference written from the
RTL, with the RAM macros compared at their pins and the synthesis stages as
hints. Registers may be merged or moved (each power-up state of the netlist
must act as one of the RTL). Unknown values of the reference must match any
value. The rule that pairs every register driving a clear with one of the
RTL is off. The block reset is ``rst_ni`` sampled as data by a synchronizer,
so the rule finds no partner for ``u_rst_ctrl.blk_rst_n_q``, and glitches on
clears are not looked for by the proofs. ``make pnr`` checks the routed design
for them instead: every clear and preset comes from
``u_rst_ctrl.blk_rst_n_q``, the PHY reset synchronizer, the ``phy_rst_ni``
port or a tie cell, through buffers and inverters only. Only a proof passes.
A difference, a time-out or any other end fails the target. As a check of the
checker, one gate of a copy of the routed netlist was changed (an AND to an
OR). That run found no counterexample but ended without a proof after about
20 minutes, which fails the target.

Gate-level runs
---------------

``dv/gls/cpt_top.sv`` gives the netlist (renamed ``cpt_top_netlist``) the
ports and parameters of the RTL top, so the testbench and its bound checkers
run unchanged. This holds only while the tests reach ``cpt_top`` through its
ports. A test that reads an internal net of the RTL (``dut.track_tick``, say)
does not compile against the netlist, and every gate-level test then fails. ``dv/gls/fakeram7_256x32.sv`` models the macro pins as the RAM
wrapper's behavioral array behaves. The cell models run without timing, and
every flop starts at X. ``dv/gls/cpt_gls_xcheck.sv`` checks on every clock
edge after the first PHY reset, while both resets are high, that
``pready_o``, ``pslverr_o``, ``irq_o``, ``dfi_phymstr_req_o``,
``dfi_phyupd_req_o``, ``dfi_phy_cmd_o``, ``phy_trn_wrdata_valid_o`` and
``phy_wl_pulse_o`` are known. ``make gls`` fails unless each test passes and
reports known outputs on a nonzero count of edges and unknown ones on none.
``make gls GLS_NETLIST=build/pnr/results/asap7/cpt_top/base/6_final.v`` runs
the same tests on the routed netlist.

Measured figures
----------------

Slack is in ps. Every figure comes from one run of each target on an export
of commit f40fbcf, which holds the RTL of this release. Layout figures come
from one run of ``make pnr``, and the utilisation counts standard cells and
macros against the core area.

=================================================  ========================  ===================
Figure                                             Measured                  Measured by
=================================================  ========================  ===================
Cells, area after synthesis                        79,984 cells,             ``make synth``
                                                   13,318.9 µm² with five
                                                   macros
Setup, slow corner, ideal clock                    +141.0                    ``make synth``
Hold, fast corner, ideal clock, no wires           +8.1                      ``make synth``
Setup, slow corner (WC), routed                    +177.0                    ``make pnr``
Hold, slow corner (WC), routed                     +66.5                     ``make pnr``
Setup, fast corner (BC), routed                    +343.5                    ``make pnr``
Hold, fast corner (BC), routed                     +20.9                     ``make pnr``
Recovery and removal, WC                           +1,687.7 and +148.2       ``make pnr``
Recovery and removal, BC                           +2,107.3 and +68.4        ``make pnr``
``dfi_mc_cmd_i`` to ``dfi_phy_cmd_o``, max, WC     +390.0                    ``make pnr``
``dfi_mc_cmd_i`` to ``dfi_phy_cmd_o``, min, BC     +239.4                    ``make pnr``
Design-rule violations (router, final check)       0 and 0                   ``make pnr``
Unrouted nets, wiring faults, antenna              0                         ``make pnr``
Utilisation                                        48.1%                     ``make pnr``
Cells and area after layout                        92,861 standard cells     ``make pnr``
                                                   (12,476.5 µm²),
                                                   1,755.6 µm² of macros,
                                                   die 31,070.8 µm²
Synthesized netlist against RTL                    equivalent                ``make equiv``
Routed netlist against RTL                         equivalent                ``make equiv``
Netlist with one gate changed against RTL          not equivalent, a         ``make equiv-diff``
                                                   witness of one frame
                                                   at ``prdata_o[3]``, the
                                                   changed cell named,
                                                   459 s
Gate-level tests passed from X, with every         4 of 4                    ``make gls``
control output known after reset
Gate-level tests passed on the routed netlist      4 of 4                    ``make gls`` with
                                                                             ``GLS_NETLIST``
=================================================  ========================  ===================

On a shared machine with four cores for the layout, ``make pnr`` took about
six minutes with synthesis, each proof of ``make equiv`` about a minute and
``make gls`` under a minute.

Notes
-----

* The RAM macro's library has one corner, so the same macro timing serves the
  slow and the fast corner.
* The final design-rule check counts by the router's rules. It also lists a
  stricter reading (staggered line ends and cuts at tight line ends) that it
  does not count as violations, and that was not examined further.
* The platform's KLayout deck (``asap7.lydrc``) was started once on the final
  GDS outside ``make pnr`` and stopped after 31 minutes, about a third of the
  way through its rules, with no result. It is not part of the gate.
* Hold is closest at the result RAM's address pins at the fast corner, where
  the macro's own hold requirement sets the margin.
