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
``CFC_TIMEOUT`` above it, and above the longest block of any patch it loads
(the patch step prints that figure). The ROM step prints the longest block
and the protected range.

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
``wreq training|tracking|update, bound|rs``       Window request
================================================  ===================================================

Unit registers are named by space and register: ``edge.start_tap``,
``edge.end_tap``, ``edge.bursts``, ``edge.lane_mask``, ``edge.lane[2]``,
``edge.bit[17]``, ``pat.threshold``, ``pat.seed[1]``, ``regs.param3``,
``regs.cmd``, ``regs.retry_limit``, ``regs.err_limit``, ``regs.track_cfg``,
``cfc.consecutive``, ``cfc.last_class``, ``cfc.count[4]``, ``dce.owed``,
``dce.win_kind``, ``seq.events``, ``seq.loop[1]``. An array index may also be
written as a suffix (``regs.param3``). PHY settings take a selection:
``phy.wr_dqs[lane 2]``, ``phy.rd_dq[bit 17]``, ``phy.rd_dq[lane 1]`` or
``phy.wr_dqs[all]``.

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

=========  ==============================================================
Parameter  Contents
=========  ==============================================================
0 to 6     Mode-register values MR0 to MR6 as the DRAM must end up, opaque
           to the block
7          Lane mask, bit l for lane l
8          Bursts or pulses per point
9          [5:0] start tap, [13:8] end tap
10         Training row, for information (``TRAIN_ROW`` is the register)
11 to 15   Reserved
=========  ==============================================================

====  ===========================  ==========================================
Code  Command                      State in this ROM
====  ===========================  ==========================================
1     Write leveling               Implemented
2     Read gate                    Fails as unsupported (reason 3)
3     Read eye                     Fails as unsupported
4     Write eye                    Fails as unsupported
5     Full training                Fails as unsupported
6     Tracking enable or disable   Implemented, reads ``TRACK_ENABLE``
7     Apply firmware settings      Fails as unsupported
====  ===========================  ==========================================

Every command has its own ROM block outside the protected range
(``job_rg``, ``job_re``, ``job_we``, ``job_full``, ``job_apply``), so a patch
can supply one by replacing that block.

Status word (``STATUS[15:0]``): [7:0] job code, [11:8] state (1 running, 2
done, 3 failed), [15:12] failure reason.

======  ==========================================================
Reason  Meaning
======  ==========================================================
1       The training window was not granted within 4,096 cycles
2       A lane in the mask found no leveling transition
3       Command not supported
4       Retry limit reached after checker or capture errors
5       Aborted by firmware
6       Error limit reached, the sequencer halted
======  ==========================================================

The interrupt-cause word has bit 0 for DONE and bit 1 for FAILED.

=================  ===========================================================
Result RAM         Contents
=================  ===========================================================
0x00 + l           Write leveling result of lane l, the ``edge_lane_result_t``
                   word: [5:0] tap, [6] at tap zero, [7] at last tap, [9] found
0xF0               Progress record: [7:0] job code, [15:8] step (1 started,
                   2 window granted, 3 results written, 4 taps applied),
                   0 when no job runs
=================  ===========================================================

ROM routines
------------

``r0`` holds zero (set at reset and in recovery), ``r1`` to ``r7`` are
scratch, ``r8`` and ``r9`` hold lane masks inside a job, and ``r10`` to
``r12`` belong to recovery.

The idle loop waits on the command event, or on the command and tracking
events while ``TRACK_ENABLE`` is set. Its wait is the swap safe point: call
depth 0 with the PC in the ROM. The vectors, the recovery routine, ``init``
and the idle loop form the protected range. The command dispatch and every
job lie above it.

Write leveling (command 1) writes RUNNING and the progress record, requests a
training window, sets the refresh hold (DDR4 forbids refresh in leveling mode),
writes MR1 = ``PARAM1`` | 0x0080, loads the sweep range, bursts and lane
mask into the edge unit and starts the leveling sweep. When the sweep ends it
stores the five lane results, checks that every lane in the mask found a
transition, writes each enabled lane's tap to ``phy.wr_dqs``, arms the
settings commit with ``SETC``, restores MR1, clears the hold, releases the
window and writes DONE with the job end and the DONE cause. If the
refresh-owed event comes first, the routine restores MR1, clears the hold,
waits in steps of 256 cycles until ``dce.owed`` reads 0, and re-enters
leveling mode. Note that the MRS waits for the command queue while the sweep
holds it.

A tracking tick runs a tracking pass: it requests a tracking window with the
grant bound from ``regs.track_cfg``, turns on MPR mode in MR3, starts the
pass, restores MR3, arms the commit and releases. A withheld grant skips the
interval, which the engine counts.

The recovery routine reads the consecutive error count, the last error class
and the progress record. If the block owns a training or tracking window, it
writes MR1, MR3 and MR6 back from the parameters and clears the refresh hold.
It releases any window it owns. Then, in this order: at ``ERR_LIMIT``
consecutive errors it writes FAILED with reason 6 and halts; after an abort
it ends the job as failed with reason 5; with no job running it returns to
the idle loop; while the count is at most ``RETRY_LIMIT`` it restarts the job
of the progress record from the beginning; otherwise it ends the job as
failed with reason 4.

Assumptions and open points
---------------------------

The routines depend on the following unit-register behavior, which the
interface document does not fix yet:

* ``regs.track_cfg`` reads ``TRACK_ENABLE`` in bit 0, ``TRACK_HYSTERESIS`` in
  [7:4], ``TRACK_PROBE_BURSTS`` in [15:8] and ``TRACK_GRANT_BOUND`` in [31:16].
* ``seq.events`` holds the events that ended the last ``WAITE`` at their
  event numbers.
* ``cfc.last_class`` reads 12 after an abort, and ``cfc.consecutive``
  includes the error that entered recovery.

A command and a tracking tick that end the same idle wait run the command,
and that tick is lost.
