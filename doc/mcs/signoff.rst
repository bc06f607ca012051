Scheduler synthesis
===================

``make synth-mcs`` synthesizes ``cpt_mcs_top`` at the ASAP7 slow corner with
one 400 MHz clock, through the same synthesis script and timing script as
Catalpa-PTS, from ``syn/mcs/cpt_mcs_top.sdc``. The SDC gives every port a
maximum delay of 40% of the period and a minimum of 100 ps outside the block.
The build defines ``CPT_MCS_ASAP7_MACROS``, so the response array maps onto
six ``fakeregfile_32x46`` macros. Setup is timed at the slow corner on an
ideal clock with wires estimated by fan-out, and hold at the fast corner
without wires. ``tools/README.rst`` names the tool behind each step.

=========================================  ==============  =================================
Figure (``make synth-mcs``)                Target          Measured
=========================================  ==============  =================================
Setup slack, slow corner                   ≥ 0             +49.6 ps
Setup slack with estimated layout wires    ≥ 0             +88.9 ps
Hold slack, fast corner                    ≥ 0             +13.1 ps
Cells                                      —               109,143
Area                                       —               16,518.6 µm², of which six
                                                           macros 494.5 µm²
Flops, latches                             —               17,837, 0
=========================================  ==============  =================================

The first run missed setup by 295 ps. The picker's column and row commands
are formed late in their cycle, and the bank unit, the queue's counts and the
register counters all computed from them in the same cycle. We fixed that in
the RTL: the bank unit forms every candidate timer value and ready flag from
its registers and lets the issue select among them, the queue counts its
entries from the registered state, the register block registers its event
inputs once, the response unit frees a slot the cycle after the host takes
it, and the scrubber checks its range on the register. The worst path now runs
from the response slot count through the picker's second stage into the slot
fields of the response unit.

Layout and the equivalence of the netlist have not been run for the
scheduler.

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
Gate-level tests passed from X                     69 of 70, and               ``make gls-mcs``
                                                   ``mcs_s2_four_misses``
                                                   fails as it does on the
                                                   RTL (known issue)
Control outputs known from the first reset         on 1,666,343 edges, and     ``make gls-mcs``
                                                   unknown on none
Testbench lines that differ from the RTL's         none in 70 tests (counts,   ``make gls-mcs``, and the RTL
                                                   figures, notes with         run of the same lines
                                                   cycle numbers)
Wall time, three jobs                              714 s, of which about       ``make gls-mcs``
                                                   60 s of synthesis
=================================================  ==========================  ======================================

The run was made at commit 6cc0ed6, whose netlist has 112,319 cells and met
setup. At the earlier commit cc1945e, where synthesis missed setup and stopped
the target, the same 70 tests gave the same results on its netlist with
``make -o synth-mcs gls-mcs``. The RTL run for the comparison took the same
list with ``dv/mcs/tb/tb.f`` and the same seeds. Four lines
(``mcs_order_chain``, ``mcs_ecc_log``, ``mcs_rand_collide`` and
``mcs_s1_slot_exhaust``) also passed by hand, with clean X checks, on the
routed netlist of an earlier RTL, before the refresh unit's change to
training windows.
