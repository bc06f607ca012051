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

Layout, the equivalence of the netlist and gate-level runs have not been run
for the scheduler.
