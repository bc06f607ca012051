Catalpa-PTS microcode
=====================

The training programs are written in a small assembly language and turned
into the ROM table and patch images by ``ucode/cpt_asm.py``, a Python 3 script
that uses the standard library only. The programmer writes no header words.
The assembler splits the source into basic blocks, puts SIGD, SIGS and SIGA in
front of each block, solves the signatures, checks every edge of the program
the way the checker will, and only then writes its outputs.

Running the assembler
---------------------

.. code-block:: text

   python3 ucode/cpt_asm.py rom ucode/rom.s --out-rtl rtl --out build/ucode
   python3 ucode/cpt_asm.py patches dv/tests/cases --rom build/ucode/rom.sym --out build/ucode
   python3 ucode/cpt_asm.py patch dv/tests/cases/wl_patch_mid.s \
       --rom build/ucode/rom.sym --out build/ucode/wl_patch_mid.phex
   python3 -m unittest discover -s ucode/tests -t .

``make ucode`` runs the first two commands and ``make test`` runs the
assembler tests. The ROM step writes the files below. The two RTL files are
committed with their generator and say so in their first line.

========================  ==========================================================
File                      Contents
========================  ==========================================================
``rtl/cpt_ucode_rom.sv``  The ROM as a constant table, data registered on ``en_i``
``rtl/cpt_ucode_pkg.sv``  ``RomId``, ``ProtLo``, ``ProtHi``, ``LongestBlock`` and
                          the addresses of the exported ROM labels (``RomIdle``...)
``rom.hex``               2,048 words for ``$readmemh``
``rom.lst``               Listing with addresses, words, blocks and S, d, A, L
``rom.sym``               One ROM label and its address per line, then the
                          protected range
``NAME.phex``             Patch image, 548 words for ``$readmemh``
``NAME.lst``              Patch listing
========================  ==========================================================

``RomId`` is the CRC-32 (the zlib polynomial) of the 2,048 ROM words taken as
little-endian bytes. ``LongestBlock`` is the longest block in cycles, that is
its body length plus the three header words. Firmware must program
``CFC_TIMEOUT`` at least two above it, and at least two above the longest
block of any patch it loads (the patch step prints that figure), because a
block that ends in a taken branch adds two refill cycles before the next
signature check. The ROM step prints the identifier, the longest block and
the protected range.

``patch`` takes ``--version`` (else the source's ``.version``, else 1),
``--rom-id`` and ``--corrupt-crc`` to build images that the patch manager must
reject, and ``--allow-protected`` to accept a redirect inside the protected
range for the same purpose.

Source syntax
-------------

One instruction per line. A comment starts with ``;`` or ``//``. A label is a
name followed by a colon, and every label begins a new block (labels
written one after the other name the same block). Registers are
``r0`` to ``r15``, loop counters ``lc0`` to ``lc3``. Immediates are expressions
of numbers and ``.equ`` names with ``+ - * | & ^ << >> ~`` and parentheses.

================================================  ===================================================
Form                                              Meaning
================================================  ===================================================
``.equ NAME, expr``                               Constant
``.org expr``                                     Place the following blocks at an address
``.protected begin`` / ``end``                    The blocks between form the protected range
``.include "file"``                               Searched beside the source, in ``-I`` folders and
                                                  in ``ucode/``
``.export label, ...``                            Put the label's address in ``cpt_ucode_pkg``
``.rept NAME, first, count`` ... ``.endr``        Repeat the lines between, with the whole word
                                                  ``NAME`` replaced by first, first + 1 and so on
                                                  (no labels inside, no nesting)
``.redirect ROM_LABEL[+k] -> LABEL``              Patch only, see below
``.version expr``                                 Patch only, header version
``add sub and or xor shl shr min max``            ``op rd, rs, rt``
``mov rd, rs`` / ``cmp rs, rt``                   MOV, and CMP (flags only)
``addi ... maxi``, ``cmpi rs, imm``               Immediate forms, 14-bit zero-extended
``li rd, imm`` / ``lih rd, imm``                  Load 16 bits, or replace ``rd[31:16]``
``movr rd, unit.reg`` / ``movw unit.reg, rs``     Unit register read and write
``rrd rd, off(rs)`` / ``rwr off(rs), rt``         Result RAM read and write
``stat status|irq, imm|rs[, end]``                Status or interrupt-cause word, ``end`` sets job end
``mrs mrN, imm|rs``                               Mode-register write
``dcmd act, bank, rs`` / ``pre, bank``            DRAM commands, also ``prea``, ``ref``, ``hold``,
                                                  ``unhold``
``grp rd|wr|mpr|lvl, count|rs[, bank]``           Group of bursts or leveling pulses
``loop lcN, imm|rs``                              Load a loop counter
``setc``, ``wrel``, ``track``, ``halt``, ``ret``  No operands
``sweep level|gate|reye|weye``                    Start a sweep
``jmp L``, ``call L``, ``blc lcN, L``             Transfers
``br cond, L``                                    ``z nz lt ge all notall any none grant nogrant``
``waitt imm|rs``                                  Timer wait
``waite ev, ...``                                 ``cmd tick sweep group refowed swap``
``waite.idle ev, ...``                            Idle wait, protected range only
``wreq training|tracking|update, bound|rs``       Window request
================================================  ===================================================

Unit registers are named by space and register: ``edge.start_tap``,
``edge.end_tap``, ``edge.bursts``, ``edge.lane_mask``, ``edge.lane[2]``,
``edge.bit[17]``, ``edge.vref_lane[3]``, ``edge.vref_bit[17]``,
``edge.vref_index``, ``edge.control``, ``edge.status``, ``edge.mpr_entry``,
``edge.mpr_exit``, ``edge.bit_offset[17]``, ``edge.lane_offset[2]``, ``pat.mode``,
``pat.mpr_pattern``, ``pat.threshold``, ``pat.seed[1]``, ``regs.param3``,
``regs.cmd``, ``regs.retry_limit``, ``regs.err_limit``, ``regs.track_cfg``,
``cfc.consecutive``, ``cfc.last_class``, ``cfc.count[4]``, ``dce.owed``,
``dce.win_kind``, ``dce.refreshes``, ``seq.events``, ``seq.loop[1]``. An
array index may also be written as a suffix (``regs.param3``). PHY settings
take a selection: ``phy.wr_dqs[lane 2]``, ``phy.rd_dq[bit 17]``,
``phy.rd_dq[lane 1]`` or ``phy.wr_dqs[all]``.

Blocks
------

A block starts at every label and ``.org``, after every block-ending
instruction (``jmp br blc call ret halt waitt waite wreq``), and at the
``.protected`` marks. When a block runs into a label without a block end, the
assembler appends ``jmp`` to the label, so every block ends with exactly one
block-ending instruction. A conditional branch, call or wait continues with
the block placed right after it. The reset block at 0x000 must fit in the
four words before the recovery vector, so it is a single ``jmp``.

The assembler refuses a block with more than 16 write-buffer writes (``rwr``
and ``stat`` together), a body over 1,023 words, a branch to an unknown label,
a fall-through off the end of a section and overlapping sections.

Every ``waite`` must see an event within ``WAIT_LIMIT`` cycles, or the checker
raises TIMEOUT. Only a wait that may last forever is written ``waite.idle``,
which sets bit 25 of the word. The assembler accepts it only inside the
``.protected`` range of the ROM and never in a patch, because the checker
treats an idle wait anywhere else as an illegal word. The ROM's idle loop
(``idle`` and ``idle_track``) holds the only two.

Signatures
----------

Each block gets a distinct random 16-bit S (the seed is fixed, so a build is
reproducible). For every edge i → j, the exit side of i and the entry side of
j are joined into one class, and each class gets a constant c. Then
A_i = S_i ⊕ c(exit of i) and d_j = S_j ⊕ c(entry of j), so every legal edge
gives s = S_i ⊕ A_i ⊕ d_j = S_j. This replaces the rule of "Control Flow
Checking and Recovering by Compiler Signatures and Hardware Checking",
section 2, which picks one predecessor per block and fails when a block has
two successors that need different adjustments, as in a guarded loop.

The assembler also writes bits [7:0] of S into bits [19:12] of the block's
last word when that word is ``jmp``, ``br``, ``blc``, ``call``, ``ret``,
``halt`` or ``waite`` (including the ``jmp`` it appends itself), and computes
the parity over the tag. ``waitt`` and ``wreq`` use those bits for their
operands and carry no tag. The checker compares the tag with Sreg as the word
leaves decode, so a PC that lands on the block end of another block at the
same body position is caught there. For example, in a block with S = 0x5A3C a
``call`` to 0x1F0 is the word 0xEC03C1F0: opcode 0x1B, tag 0x3C, target
0x1F0, and bit 31 set for even parity.
Overlay blocks carry the tags of their own S, which is the replaced block's S
for a whole-block redirect.

A call clears Sreg and Areg, so a subroutine entry is checked with d = S. The
same holds for the vectors. Their classes therefore have c = 0. The block
after a call is an edge from the calling block, because the return restores
the caller's Sreg and Areg. Constants of different classes are distinct, so
a jump between classes is caught. A jump within one class is not, and all
c = 0 classes look alike to the checker.

Patches
-------

A patch source is assembled at 0x800 upward and may jump or call to any ROM
label. ``.redirect ROM_LABEL -> LABEL`` replaces a whole ROM block, and the
overlay block takes the replaced block's S and d. ``.redirect ROM_LABEL + k ->
LABEL`` enters the overlay at body word k of the block (k ≥ 1, below its
length). The CAM entry then holds the ROM address of that word, k and the
block's S. The overlay block's d is solved against the block's S and A, since
those are in Sreg and Areg at the redirect. An overlay block that leaves to a
ROM block joins that block's class, whose constant the ROM fixes. An overlay
block that needs two different ROM constants cannot be solved, and the
assembler stops with an error. The patch step reads ``rom.hex`` beside
``rom.sym`` and checks every overlay edge, every redirect and every ROM edge
into a replaced block.

================  ======================================================================
Word              Contents
================  ======================================================================
0                 Version
1                 ROM identifier (``RomId`` of the ROM the patch was built against)
2                 Word count of the image
3                 CRC-32 over image words 0 to count − 1, then the 16 (CAM_LO, CAM_HI)
                  pairs, each word as little-endian bytes
4 + 2i            CAM_LO of entry i: [0] valid, [11:1] ROM address, [20:12] overlay offset
5 + 2i            CAM_HI of entry i: [7:0] block offset, [23:8] source signature
36 + k            Image word k, k = 0 to 511, zero past the count
================  ======================================================================

Firmware interface
------------------

Firmware writes the ``PARAM`` registers, then ``CMD``. The microcode takes
the command at its idle wait and reports through the status word and the
interrupt-cause word, both written through the write buffer behind the
results.

=========  ======================================================================
Parameter  Contents
=========  ======================================================================
0 to 6     Mode-register values MR0 to MR6 as the DRAM must end up, opaque to the
           block except for the bits named below
7          Lane mask, bit l for lane l (lanes this build lacks are dropped)
8          [7:0] bursts or pulses per point, 0 acts as 1
9          [5:0] start tap, [13:8] end tap
10         [3:0] bank of the write-eye bursts ({bg, ba}); the row is ``TRAIN_ROW``
11         Read eye: [5:0] first read Vref code, [13:8] step. Command 7: lane 0
12         Write eye: [5:0] first VrefDQ value, [13:8] step, [14] VrefDQ range,
           [16] PRBS-15 instead of PRBS-7. Command 7: lane 1
13         Read gate: [5:0] gate margin in taps. Command 7: lane 2
14, 15     Command 7: lanes 3 and 4
=========  ======================================================================

A zero in PARAM11 [13:0] selects read Vref codes 2, 6, ... 62 (first 2, step
4). A zero in PARAM12 [13:0] selects VrefDQ values 8, 10, ... 38 (first 8,
step 2). A zero gate margin selects 4 taps. Every Vref sweep has 16 steps,
and the code or value wraps at 6 bits, so firmware keeps first + 15 × step
below 64. PARAM11 to PARAM15 belong to the command about to run, so
firmware writes them before each command.

====  ===========================  ==========================================
Code  Command                      Window
====  ===========================  ==========================================
1     Write leveling               Training
2     Read gate                    Training
3     Read eye with read Vref      Training
4     Write eye with VrefDQ        Training
5     Full training (1 to 4)       One training window for all four
6     Tracking enable or disable   None, reads ``TRACK_ENABLE``
7     Apply firmware settings      Update
====  ===========================  ==========================================

Every command has its own ROM block outside the protected range, so a patch
can change one by replacing that block.

Status word (``STATUS[15:0]``): [7:0] job code, [11:8] state (1 running, 2
done, 3 failed), [15:12] failure reason.

======  ==================================================================
Reason  Meaning
======  ==================================================================
1       The window was not granted within 4,096 cycles
2       A lane in the mask found no transition (leveling, gate) or no
        window at any Vref step (read eye, write eye)
3       Command not supported
4       Retry limit reached after checker or capture errors
5       Aborted by firmware
6       Error limit reached, the sequencer halted
======  ==================================================================

The interrupt-cause word has bit 0 for DONE and bit 1 for FAILED. Full
training writes them once, at its end.

Result RAM
~~~~~~~~~~

Lane and bit results are the edge unit's words (``edge_lane_result_t``,
``edge_bit_result_t`` and the Vref lane word). Where the job applies a code,
the word carries it in [31:26]. A bit's eye is its longest run of passing taps
(the first of equal runs), from left to right. Its window counts the passing
taps, right − left + 1, and a lane's smallest bit window is the least window
of its eight bits. An eye center is (left + right) / 2, rounded down. A lane
outside the mask keeps its old words in the RAM.

===========  ========  ==============================================================
Word         Job       Contents
===========  ========  ==============================================================
0x00 + l     1         Leveling result of lane l: [5:0] tap, [6] at the start tap,
                       [7] at the end tap, [9] found. A lane that never passes
                       reports the end tap with [7] set and [9] clear
0x08 + l     2         Gate result of lane l, same layout, and [31:26] the gate code
                       placed (tap + margin, at most 63)
0x10 + l     3         Read Vref result of lane l: [5:0] best code, [14:8] smallest
                       bit window there, [16] found
0x18 + l     4         VrefDQ result of lane l at the chosen value, same layout
0x1D         4         [5:0] chosen VrefDQ value, [14:8] smallest window over the
                       lanes, [20:16] lanes that found a window
0x1E         4         MR6 value the DRAM holds after the job, training mode off
0x20 + b     3         Read eye of bit b at its lane's best code: [5:0] left,
                       [13:8] right, [16] at the start tap, [17] at the end tap,
                       [18] found, [31:26] read DQ code placed
0x48 + b     4         Write eye of bit b at the chosen VrefDQ, same layout, with the
                       write DQ code placed
0x70 + k     4         Scan of VrefDQ step k (k = 0 to 15): [5:0] value, [14:8]
                       smallest window over the lanes; 0x80 holds the repeat pass
0xF0         all       Progress record, 0 when no job or tracking pass runs
===========  ========  ==============================================================

The progress record holds [7:0] the job code, [15:8] the step of the running
routine (1 started, 2 window granted, 3 results written, 4 settings applied,
5 tracking pass with job code 0, and 0 between routines), [23:16] the stage
reached and [31:24] the stage to stop at. Stages count the routines of the
training sequence already completed: 0 none, 1 leveling, 2 gate, 3 read eye,
4 write eye. After each routine the driver writes step 0 with the stage
advanced, for example 0x04010005 in full training once leveling is done.

Firmware should copy the MR6 value of word 0x1E into PARAM6, because the
recovery routine and any reinitialization take MR6 from there.

ROM routines
------------

``r0`` holds zero (set at reset and in recovery), ``r1`` to ``r7`` are
scratch, ``r8`` and ``r9`` hold lane masks inside a job, ``r10`` to ``r12``
belong to recovery and ``r12`` carries the job code. ``r13`` is the progress
record base of the running job, and on entry to the dispatch it holds the
stage to resume from. ``r14`` and ``r15`` hold the state of a Vref sweep.

The idle loop waits on the command event, or on the command and tracking
events while ``TRACK_ENABLE`` is set. When both are pending, the wait takes
the command, and the tick ends the idle wait that follows the job. Its wait
is the swap safe point: call depth 0 with the PC in the ROM. The vectors, the
recovery routine, ``init`` and the idle loop form the protected range. The
command dispatch and every job lie above it.

Training jobs
~~~~~~~~~~~~~

The four training routines (``rt_wl``, ``rt_rg``, ``rt_re``, ``rt_we``) are
subroutines that run inside a training window and return 0 or a failure
reason in ``r1``. Commands 1 to 5 share one driver, ``job_stages``: it writes
RUNNING, requests the window, calls the routines from the first stage up to
the stop stage, and records each completed stage. Command 1 runs stage 0
only, and command 5 runs all four. The driver then releases the window and
writes DONE with the job end, or FAILED with the routine's reason. The call
depth never passes 2.

Each routine sets SETC once its settings are final, so the next checkpoint
makes them the recovery point together with the results. A routine that
fails puts back any setting it changed, so the release, which needs live
equal to committed, is never held up. Every routine that enters a mode in
which DDR4 forbids refresh sets the refresh hold first and clears it after
leaving the mode. Before each sweep, ``pay_owed`` waits in steps of 256
cycles until ``dce.owed`` reads 0 and then sets the hold.

Two subroutines store the lane words of a sweep. ``lane_found`` (leveling,
gate) and ``vref_found`` (read and write eye) store the word of each lane in
the mask at its address and gather the found bits of those lanes, and they
skip every other lane, so its words keep their values even when the job
fails. The eyes place their bits through ``put_bit``, which forms a bit's
center from its edge word, stores the word with the code and returns the
code for the setting write.

Every sweep wait also ends on the refresh-owed event. ``sweep_event`` then
asks the edge unit to pause after its current point (``edge.control`` bit
0), waits for ``EvSweep`` and reads the paused flag (``edge.status`` bit 3).
The flag is low when the sweep ended before the request could be taken, and
the routine goes on to its results. Otherwise the routine leaves the mode
(MR1 = ``PARAM1``, MR3 = ``PARAM3``, or MR6 at the step's value with training
off) and calls ``payback``, which clears the hold, waits 256 cycles at a time
until ``dce.owed`` reads 0 and sets the hold again. The routine then writes
the entry MRS again and resumes the sweep (``edge.control`` bit 1). The
engine keeps tMOD and tWLMRD after the MRS, as it does at the start of a
sweep. Note that a refresh-owed event that fires after a sweep has ended
stays pending, so the next sweep pauses after its first point and finds
nothing owed.

Write leveling sets the hold, writes MR1 = ``PARAM1`` | 0x0080 and sweeps
``wr_dqs``. It stores the results of the lanes in the mask, checks that each
of them found a transition, writes each enabled lane's tap to ``wr_dqs`` and
restores MR1. A lane's tap is the first tap at which the lane samples CK high
after a tap at which it sampled CK low. A lane without such a tap that samples
CK high at the start tap reports the start tap.

Read gate sets MPR mode (MR3 = ``PARAM3`` | 0x0004) under the hold and
sweeps ``rd_gate`` over MPR reads. Each lane's gate goes to its first
passing tap plus the margin. The default margin of 4 taps puts the gate in
the middle of a gate window of 8 taps, measured from the opening edge, which
is the only edge the sweep finds. The margin is also written to the tracking
gate offset of every lane before the sweep. Once the codes are placed, the
routine has the edge unit cut each lane's offset to 63 less its first passing
tap (``edge.control`` bit 3), so that the gate less its offset is always the
first passing tap, even where the placed code was clamped at 63. The gate
probes thus sit on the opening edge and one margin past the gate. A lane
that passes at the start tap is placed from the start tap.

The read eye saves the five ``rd_vref`` codes, then runs 16 Vref steps. A
step writes the step's code to ``rd_vref`` of every lane, enters MPR mode
under the hold and sweeps the read eye with the code itself as the Vref
index and the keep flag set. The edge unit thus keeps, per lane, the code
with the widest smallest bit window, the first of equal ones, and every
bit's edges there. At the end each lane in the mask takes its best code, and
every read DQ of the lane goes to the center of its window at that code.
Lanes outside the mask get their saved code back. Finally every bit of the
mask takes its own tracking probe offset from its window at the kept code
(``edge.control`` bit 2): offset = (right − left) / 2, rounded down, which
is the center less the left edge. The minus probe therefore lands on the
last passing tap on the left, and the plus probe on the right edge or one
tap inside it. For example a bit with edges 20 and 37 is placed at 28 with
offset 8, and probed at 20 and 36. Each bit has its own offset because a
single offset taken from the narrowest eye would let the center of a wider
eye trail by two taps or more before either probe fails.

The write eye sets PRBS-7 (or PRBS-15) and the bank from ``PARAM10``. All
lanes share the rank's one MR6, so each VrefDQ step clears the Vref results
first, and the edge unit's per-lane minimum then scores that step alone. A
step writes MR6 with training mode on and the step's value, sweeps the
write eye, and leaves training mode at the same value. The step whose
smallest window over the lanes is widest wins, the first of equal ones. A
seventeenth pass at the winning value leaves that value's per-bit edges in
the edge unit, and every write DQ of the lanes in the mask goes to its
center. The routine then sets the compare back to MPR and the bank to MPR
location 0, which tracking expects. On a failure MR6 goes back to
``PARAM6``.

The MR6 value the routine writes is ``PARAM6`` [13:8] (tCCD_L and the bits
above the value field) with [7] training enable, [6] the range from
``PARAM12`` [14] and [5:0] the value. Other bits of ``PARAM6`` [7:0] are
replaced.

Full training calls the four routines in one window. After each routine the
record's stage advances, in the block after the routine's SETC, so a
checkpoint commits the stage with or after the settings that it records. A
retry starts full training again at the recorded stage with a new window.

MPR reads compare against ``pat.mpr_pattern``, which every MPR job sets to
0xAA. DDR4 sends MPR bit 7 first in serial mode, so MPR page 0 location 0
(0b0101_0101) arrives as 0, 1, 0, 1 and so on in beats 0 to 7, and the
pattern register holds beat b in bit b. The reset value 0x55 would fail every
compare.

Tracking and settings
~~~~~~~~~~~~~~~~~~~~~

A tracking tick runs a tracking pass. Before the request it sets the lane
mask from ``PARAM7``, the MPR pattern and location, and the two MR3 values
(``edge.mpr_exit`` = ``PARAM3``, ``edge.mpr_entry`` = ``PARAM3`` | 0x0004 with
bit 15 set). It then requests a tracking window with the grant bound from
``regs.track_cfg``. A withheld grant skips the interval, which the engine
counts. No hold is needed, because a tracking window has no refresh.

A pass probes each tracked delay at its code less and plus its probe offset.
The delay votes toward the probe that passed when the other failed (up for
the plus probe), and not at all when both pass or both fail. It moves one
tap after ``TRACK_HYSTERESIS`` votes in a row in one direction. The reset
values (interval 5,000, hysteresis 2) let a delay that has fallen one tap
behind move within two passes. When the controller holds every second grant
to the bound, those two passes take at most 20,000 cycles, which is half the
period of the specified drift of one tap per 40,000 cycles. A shorter
interval raises the bus time that tracking takes (under 200 cycles per
window), and a hysteresis of 1 would move a delay on a single noisy probe.

The tracked centers stay within the specified two taps only while the eye
lies inside the tap range. Probes are clamped to taps 0 and 63 and a move
stops there, so a delay never wraps and stays inside the visible part of an
eye cut at tap 0 or 63. With the 8-tap gate window, the gate's plus probe
lies one tap past the window (the opening edge plus twice the margin), so a
gate with no drift votes down and moves a tap down. It may then step between
those two codes.

The window holds three short blocks: the grant check, ``TRACK`` with its
wait, and SETC, release and a one-cycle ``WAITT``. The edge unit queues the
MPR entry ahead of its first probe and the MPR exit right behind its last
read group, so the exit goes out as soon as the last capture is in, while the
votes are still being formed. The ``WAITT`` is there only for its checkpoint,
which commits the move two cycles after SETC, so the release that is already
queued does not wait for a jump and a block header.

The window at capture latency 24 and ``SETTLE`` 8 runs as follows, in cycles
from the grant (``top_track_drift``, seed 3):

==========  =============================================================
Cycle       Step
==========  =============================================================
0 to 1      ``WREQ`` completes
2 to 5      Grant check (header and branch)
6 to 8      Header of the ``TRACK`` block
9           ``TRACK``, and the MPR entry request in the next cycle
11          First probe written, MPR entry on the bus in cycle 13
20 to 52    Four MPR reads, captures, group result
52          Result of probe 1, probe 2 written in the same cycle
93, 134     Results of probes 2 and 3, each with the next probe's write
175         Result of probe 4, MPR exit on the bus in cycle 176
176 to 177  Move written, end of the pass
179 to 184  Header, SETC, release, ``WAITT`` and its checkpoint
186         Release taken, the window ends
==========  =============================================================

Each later probe takes 41 cycles: 9 from the write to the first read
(``SETTLE`` and the engine's issue), 6 for four reads at tCCD 2, the
capture latency of 24 and 2 for the compare.

Command 7 requests an update window and, for each lane l whose
``PARAM11 + l`` [31] is set, writes [5:0] to ``wr_dqs``, [13:8] to
``rd_gate`` and [21:16] to ``rd_vref`` of lane l. It then arms the commit
and releases. Per-bit codes are not covered. A lane this build lacks is
ignored.

Recovery
~~~~~~~~

The recovery routine reads the consecutive error count, the last error class
and the progress record. If the block owns a training or tracking window, it
writes MR1 and MR3 back from the parameters and clears the refresh hold. MR6
is written back from ``PARAM6`` only when the record names command 4 or 5,
the jobs that enter VrefDQ training mode, because at other times the DRAM
may hold a trained value that ``PARAM6`` lacks. The routine releases any
window it owns and polls ``dce.win_kind`` every 64 cycles until the window
has ended. Then, in this order: at ``ERR_LIMIT`` consecutive errors it
writes FAILED with reason 6 and halts; after an abort it ends the job as
failed with reason 5; after an error in a tracking pass
it returns to the idle loop; with no record at all it reports job 0 as
failed with reason 4; while the count is at most ``RETRY_LIMIT`` it restarts
the job of the record, and full training resumes at its recorded stage;
otherwise it ends the job as failed with reason 4.

The release waits until every owed refresh is paid, and refreshes keep
falling due while they are paid, so with ``T_RFC`` close to ``T_REFI`` the
wait can run to many refresh intervals. The routine therefore also reads
``dce.refreshes`` at every poll and starts its count of 128 polls again
whenever the value has moved. It gives up only 8,128 cycles after the last
refresh, while the release needs at most 4,108 cycles after a refresh
(``ReleaseProgress`` in ``cpt_dce.sv``, computed at the largest value of
every timing register, ``SETTLE`` and ``CAPTURE_TIMEOUT``). The
mode-register writes queued ahead of the release add less than 800 cycles.
A window can still be held when the routine gives up only after a fault or
with ``T_RFC`` above its limit, and the routine then goes on as if the
window had ended.

A tracking pass marks the record with job 0 and step 5 while it runs, so it
is told apart from an empty record. The empty record covers an error that
comes after the idle wait has taken a command and before the job has
committed its first progress record. The command event is gone by then, so
without the failed status firmware would wait for an answer that never
comes. Firmware that sees job 0 fail after writing ``CMD`` writes the command
again. An error while the sequencer idles with no command gives the same
status. That report carries no job end, so the consecutive error count goes
on toward ``ERR_LIMIT``.

Budgets
-------

The ROM holds 2,008 of 2,048 words in 296 blocks, and its ``RomId`` is
0x25E1B0B3. The longest block is ``wl_apply0`` at 54 cycles (body and
header), so ``CFC_TIMEOUT`` must be at least 56, which its reset value
meets. No block has more than 3 write-buffer writes. ``make ucode`` prints
the word count, the identifier, the longest block and the protected range.

The cycle counts below are estimates from the instruction counts and the
budget of the specification (tCCD_L 2, capture latency 16, SETTLE 4, 64
taps, 16 bursts). Only the tracking window has also been measured.

==================  ===========  ===============================================
Job                 Cycles       Made of
==================  ===========  ===============================================
Write leveling      6,000        One sweep of about 5,600, MRS and results
Read gate           4,000        One sweep of about 3,600
Read eye            62,000       16 sweeps of about 3,600, payback and centering
Write eye           110,000      17 sweeps of about 6,100, payback and centering
Full training       about        The four above in one window, against a target
                    182,000      of 2,000,000
Tracking window     about 140    Grant to release at L = 16 and S = 4; 183 at
                                 L = 24 and S = 8 (186 measured by
                                 ``top_track_drift`` in ``make top``)
==================  ===========  ===============================================

Assumptions and open points
---------------------------

The routines depend on the following unit-register behavior, which the
interface document does not fix yet:

* ``regs.track_cfg`` reads ``TRACK_ENABLE`` in bit 0, ``TRACK_HYSTERESIS`` in
  [7:4], ``TRACK_PROBE_BURSTS`` in [15:8] and ``TRACK_GRANT_BOUND`` in [31:16].
* ``seq.events`` holds the one event that the last ``WAITE`` took, at its
  event number. A ``WAITE`` takes the lowest-numbered pending event of its
  mask and leaves the others pending.
* ``cfc.last_class`` reads 12 after an abort, and ``cfc.consecutive``
  includes the error that entered recovery.
* ``dce.win_kind`` reads no window (3) once a release has taken effect. The
  recovery routine polls it so that a retry's request never meets the window
  being released, and so that it never halts while the release is queued.
* ``dce.refreshes`` reads the number of refreshes the engine has issued in
  [7:0], wrapping at 256 and zero after reset. The recovery routine polls far
  more often than every 256 refreshes, so a change is never lost to the wrap.
