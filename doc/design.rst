Catalpa-PTS design
==================

This page describes the units inside ``cpt_top`` and the signals that pass
between them. What is visible at the block's ports and registers is specified
in the interface document. The types named here are in ``cpt_pkg``, and the
connections are exactly those of ``rtl/cpt_top.sv``.

There is one clock. Every unit except the context guard runs on the block
reset. The context guard keeps its PHY settings on the PHY reset and the rest
of its state on the block reset. Every signal in the tables below is driven
from a flop unless the table says it is combinational.

Units
-----

.. code-block:: text

      APB ──► cpt_regs ──cfg──► all units           events ──► cpt_seq
                 │  ▲                                            │  ▲
        patch    │  │ status                          fetch/CAM  │  │ word
        window ──┤  └────────────── cpt_ctx ◄── setting writes ──┤  │
                 ▼                    │ ▲     result writes      ▼  │
             cpt_patch ◄── safe ──────┘ │                       cpt_cfc
                 │ overlay banks       │ setting writes            │ err, checkpoint
                 ▼                     │                           ▼
              cpt_seq ── commands ──► cpt_dce ── descriptors ──► cpt_pat ──► cpt_edge
                                       │ DFI                        ▲ capture
                                       ▼                            │
                                  controller, PHY ─────────────────┘

=============  ==============================================================
Unit           Job
=============  ==============================================================
``cpt_seq``    Three-stage fetch, decode and execute, registers, flags, loop
               counters, call stack, wait timer, event latch.
``cpt_cfc``    Signature and adjusting registers, enter-exit FSM, body count,
               timeout, signature stack, error classes, counters and logs.
``cpt_ctx``    Live and committed PHY settings, write buffer, result RAM port.
``cpt_patch``  Overlay banks, redirect CAM, shadow loading, CRC-32, swap.
``cpt_dce``    DFI handshakes, command mux, request queue, timing, refresh.
``cpt_pat``    Pattern generation, capture compare, majority accumulation.
``cpt_edge``   Point executor, sweep engine, tracking engine.
``cpt_regs``   APB slave, registers, interrupts.
=============  ==============================================================

Pipeline of the sequencer
-------------------------

Fetch presents an address to the ROM and to the overlay fetch port of the
patch manager. Both return the word one cycle later. Decode checks parity,
classifies the word and reads the register file. Execute runs the ALU, issues
unit requests and resolves block-ending instructions. A taken branch resolves
in execute in cycle t, the target address is registered and presented in cycle
t+1, and the target's SIGD is in decode in cycle t+2. The two words behind the
branch are flushed, so a taken branch costs two bubbles.

The register written in execute is forwarded to decode in the same cycle, so a
word can use the result of the word just ahead of it. That path runs through
the ALU and ends at the execute registers, and we keep everything else off it.
Decode merges the first register operand with the immediate into one operand,
and execute builds every request payload from that operand, the second one and
the RAM offset. The result RAM address of ``RRD`` and ``RWR`` is therefore
added in execute, so ``wb_wr.addr`` and ``wb_rd.addr`` come from an 8-bit
adder on flops rather than from a flop. ``WAITT`` loads its timer from the
operand in its first execute cycle. The ALU adds and subtracts with prefix
adders, because synthesis maps a plain 32-bit add to a carry chain that takes
most of the period on its own. No instruction takes an extra cycle for this.

The redirect CAM is searched on every next-PC candidate (PC + 1, branch
target, return address, vector) in parallel with the branch decision. The
sequencer drives ``cam_key_o`` combinationally and the patch manager answers
``cam_result_i`` combinationally, so the path from execute to the RAM address is
a compare and a mux.

A word is handed to the checker (``cfc_word_o.valid``) in the cycle it moves
from decode to execute, that is when decode holds a valid word, execute is not
stalled, and no flush happens in that cycle. A flushed word never reaches the
checker. A word that fails parity or has an undefined opcode is handed to the
checker but never executes. Decode passes the idle bit of ``WAITE`` to
execute, and execute raises ``cfc_exec.bounded_wait`` in every cycle that a
``WAITE`` without it is there. The sequencer itself ignores the tag bits of
a block end and waits the same way on both kinds of ``WAITE``, because the
rules for both belong to the checker.

Unit interfaces
---------------

Unit registers
~~~~~~~~~~~~~~

``MOVR`` and ``MOVW`` use one request bus, ``ureg_req``, driven by the sequencer
in its execute stage for exactly one cycle. The unit that owns the space in
``ureg_req.addr.space`` acts on it. A write takes effect at the end of the
request cycle. A read is answered in the next cycle with ``ureg_rsp.valid`` and
the data. Every unit drives zero on ``ureg_rsp`` when it is not answering, and
the top level ORs the responses. A read of an unassigned index returns zero.
The sequencer answers ``SpaceSeq`` itself, the context guard ``SpacePhy``, the
checker ``SpaceCfc``, the command engine ``SpaceDce``, pattern and compare
``SpacePat``, the edge unit ``SpaceEdge`` and the registers ``SpaceRegs``.

A ``SpacePhy`` read returns the live code of the class and index in
``phy_index_t``, zero-extended, and ignores ``sel``. An index past the build's
bits or lanes reads zero. ``RegsIdxTrackCfg`` packs the tracking registers so
that a ``WREQ`` can take its bound from a register after a shift:

===========  ===========================
Bits         Field
===========  ===========================
[0]          ``CTRL.TRACK_ENABLE``
[7:4]        ``TRACK_HYSTERESIS``
[15:8]       ``TRACK_PROBE_BURSTS``
[31:16]      ``TRACK_GRANT_BOUND``
===========  ===========================

Setting writes
~~~~~~~~~~~~~~

The sequencer and the edge unit each drive a ``phy_wr_t`` into the context
guard and hold it until their ready is high (``wr_ready_o`` for the sequencer,
``edge_wr_ready_o`` for the edge unit). They are never valid together. Both
readies are low while ``bursts_busy_i`` is high (the capture interlock). An
accepted write with ``set_ok_i`` high and ``set_frozen_i`` low updates every
masked live code at the end of the accept cycle, and ``set_change_o`` pulses in
the next cycle if any code changed. Any other accepted write changes nothing
and raises ``win_err_o`` in the accept cycle, while the write is still in the
sequencer's execute stage, so the checker logs the PC of the MOVW. The engine
reports a dropped DRAM command the same way.

The engine raises ``set_frozen`` from the cycle it takes a release until the
release leaves its queue. In that span a sequencer write is taken and refused,
which is the WINDOW error of a setting write after ``WREL``. We refuse it
rather than hold it, because the release may be waiting for a checkpoint that
the sequencer reaches only after the write. ``edge_wr_ready_o`` stays low
instead, so the edge unit starts no write until the window has ended, and its
write is then refused for want of a window.

A write accepted in the cycle of an error is consumed and changes nothing,
and raises no ``win_err_o``, because the restore wins. ``set_change_o`` also
pulses after a restore that changes a live code, so SETTLE counts from it.
``dirty_o`` is registered from the next-state values, so it is exact in every
cycle: it is high exactly when a live code differs from its committed copy.

Checkpoints, commits and restores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``chkpt`` is a one-cycle pulse from the checker. It commits every write-buffer
entry accepted up to and including its cycle. It copies the live settings to
the committed ones only if a ``SETC`` instruction executed since the last
commit or restore (``commit_arm`` pulses when it does). Other checkpoints
commit results and status only, so trial settings of a sweep never become the
recovery point. A ``commit_arm`` pulse in the checkpoint cycle itself counts,
and a setting write accepted in that cycle is part of the commit. When ``err``
and ``chkpt`` come in the same cycle the error wins: nothing is committed and
the uncommitted entries are dropped.

Both copies of the settings are reset by ``phy_rst_ni`` only, to 0 for every
code, and codes of bits and lanes past ``NumLanes`` stay 0. While
``blk_iso_i`` is high the guard holds live at committed, keeps
``wr_ready_o`` low and makes no commit. The arm is on the block reset, so
the first checkpoint after a block reset never commits probe settings.

``err`` is a one-cycle pulse of ``err_t`` from the checker, which collects every
error source and classifies it. Every unit acts on it at the clock edge that
ends the pulse: the guard copies committed to live and drops uncommitted buffer
entries, the sequencer flushes and enters the recovery vector, the engine drops
unissued commands and withdraws a pending window request, pattern and compare
discards the captures of bursts already issued, the edge unit aborts, and the
patch manager falls back to the ROM if ``in_patched`` is high and the class is a
control-flow fault.

Control-flow checker
~~~~~~~~~~~~~~~~~~~~

The checker follows every word on ``cfc_word`` through a block FSM: SIGD, SIGS,
SIGA, then body words up to one block end. SIGD forms Sreg ⊕ Areg ⊕ d in a
register, and SIGS compares it with S, so the signature is compared in the
cycle SIGS arrives. For a taken branch that executes in cycle t the compare
happens in t+3 and ``err`` pulses in t+4, before any body word of the wrong
block executes. A passing compare pulses ``chkpt`` in the next cycle, and so
does the completion check of a block that ends with WAITT, WAITE or WREQ (the
cycle the waiting instruction enters execute). HALT gives no checkpoint and
stops the block timer until the next block.

The checker uses these ``cfc_exec`` fields. ``call`` and ``ret`` push and pop
(Sreg, Areg) at the end of their cycle. ``depth`` is the sequencer's call depth
after that cycle's call or return, and it is compared every cycle with the
signature stack's next depth. ``vector`` clears Sreg, Areg and the stack and
restarts the block FSM, and a word in the same cycle belongs to the new block.
``waiting`` and ``stall`` hold the timer. ``buf_write`` counts toward the
block's write limit from the passing SIGS on. ``job_end`` is taken when the
next checkpoint commits it. ``bounded_wait`` and ``wait_begin`` drive the
event wait bound.

The timer restarts at every passing SIGS and at a vector, and counts every
other cycle that is not held. With ``CFC_TIMEOUT`` = T, the next SIGS may
arrive up to T counted cycles after the last one. Otherwise TIMEOUT is
detected in the cycle the count reaches T, and ``err`` pulses one cycle later.

At a tagged block end (JMP, BR, BLC, CALL, RET, HALT and WAITE) the checker
compares bits [19:12] of the word with Sreg[7:0] in the cycle of the
hand-over, next to the body count, and either mismatch is BLOCK_LEN. Sreg is
always current there. SIGS loads it at the end of its own hand-over cycle,
and the shortest block hands its block end over two cycles later. A CALL or
RET changes Sreg at the end of its execute cycle, and the next word is handed
over no earlier than two cycles after that, because the transfer flushes
fetch and decode. A swap happens while the idle WAITE waits, after its tag
was checked. The compare feeds only the error register, beside the body
count, so it stays off the sequencer's next-PC path.

An idle WAITE (bit 25 set) is legal only at a PC from ``ProtLo`` to
``ProtHi``, the module's parameters, which default to the values of
``cpt_ucode_pkg``. Anywhere else, the overlay included, the word is ILLEGAL
in its hand-over cycle, like an undefined opcode. Every other WAITE is
bounded by ``WAIT_LIMIT``. A counter restarts at ``wait_begin`` and counts
the cycles that ``bounded_wait`` stays high, so with ``WAIT_LIMIT`` = W and a
WAITE that enters execute in cycle t, TIMEOUT is detected in cycle t + W if
the WAITE is still in execute, even when its event ends the wait in that
cycle, and ``err`` pulses in t + W + 1. A wait that ends in t + W − 1 passes.
The error is logged with ``cfc_exec.pc``, the WAITE's PC. ``WAIT_LIMIT`` = 0
disables the bound. The longest bounded waits of the ROM are the sweep waits
(``waite sweep, refowed``), and the reset value lies far above them, so
firmware changes it only for a sweep far longer than the ROM's jobs run.

A mid-block redirect arrives as the overlay's SIGD with ``redirect`` set. It
passes when the number of body words already taken from the source block
equals ``redirect_offset`` and Sreg equals ``redirect_sig``. The SIGD is then
checked like any block entry. A redirected word that is not a SIGD is an
ENTER_EXIT error. A redirect where a header is due is an ordinary block entry.

Every source is collected in one cycle. When several fire, the lowest class
number wins, so a control-flow class always wins over CAPTURE, DFI, REFRESH
and ABORT. Every source that fired is counted. ``err`` is registered and never
high in two consecutive cycles. Sources that fire in the cycle of an ``err``
pulse are counted but raise no second pulse, because every unit is already
recovering. After an error the checker ignores the control flow and the depth
until ``vector``. The errors of other units are still reported.

Word classes (SIGNATURE, ENTER_EXIT, BLOCK_LEN, PARITY and ILLEGAL) are logged
with the word's PC and the others with ``cfc_exec.pc``. A word with bad parity
or an undefined opcode, and an idle WAITE outside the protected range, raise
only their own class. ``in_patched`` is set by any
word with a PC in the overlay. It is cleared, like the consecutive count, in
the cycle of the checkpoint that commits a ``job_end``. So an error that drops
the DONE write leaves both set. ABORT is not added to the consecutive count.

======================  ===========================================================
``SpaceCfc`` index      Read value
======================  ===========================================================
``CfcIdxLastClass``     Class of the last error (0 before any)
``CfcIdxLastPc``        PC of the last error
``CfcIdxConsecutive``   Errors since the last committed job end, saturating at 65,535
``CfcIdxInPatched``     ``in_patched``
``CfcIdxCount0`` + c    Sources of class c counted, saturating at 65,535
======================  ===========================================================

Write buffer
~~~~~~~~~~~~

``wb_wr`` carries a result RAM write, a status write or an interrupt-cause
write. It is held until ``wb_wr_ready_o``. ``wb_rd`` is held until
``wb_rd_rsp_o.valid`` pulses with the data, which is the youngest buffer entry
to the same RAM address or else the RAM word. The guard drains committed
entries one per cycle in order. A drained RAM entry goes to the RAM. A drained
status or interrupt-cause entry leaves on ``stat_wr_o`` to the registers in the
same cycle. ``wb_empty_o`` is high when the buffer holds no entry.

The lookup registers a match vector over the 16 entries in the request cycle
and picks the youngest match in the next, so the answer comes two cycles after
the request when the RAM port is free. A RAM read goes out with the lookup when
the port is free, and is used on a miss. The drain has the port first, and
sequencer and APB reads take turns when both wait. An error cancels a read in
flight and no answer follows. The sequencer has one request out at a time, so
no write arrives while a read is in flight (asserted), and no later write can
reach the RAM ahead of a read. A block reset discards every buffered entry,
committed or not. The RAM keeps its contents.

Command requests
~~~~~~~~~~~~~~~~

``dce_req_t`` is held until the engine's ready. The engine takes requests from
the edge unit while ``edge_owner_i`` is high and from the sequencer otherwise.
``DceRelease`` is queued like a command, so a release waits behind every
earlier command. The engine executes it once every owed refresh is paid, the
timings that gate the controller's next command and SETTLE since the last
setting change have run out, no burst is outstanding and the live settings
equal the committed ones (``dirty_i`` low). ``set_change_i`` comes in the first
cycle of new codes, and the release goes out at the earliest SETTLE − 1 cycles
later, so the request falls after SETTLE cycles of stable codes. Because the
settings are frozen while the release is queued, no code changes in the
release cycle itself.

Refreshes keep falling due every ``T_REFI`` while a release waits, and the
engine pays each of them first. After the last one the release needs tRFC
and one more cycle with nothing owed, before the next refresh falls due,
which is where the limit of ``T_REFI`` − 2 on ``T_RFC`` comes from. The
assertion ``ReleaseProgress`` bounds the wait by the timing registers, SETTLE
and ``CAPTURE_TIMEOUT``. It counts only the cycles in which nothing is owed
and starts again at every refresh, so it holds however long a payback takes.
Note that it would not notice a release that refreshes hold off forever,
which can happen only above the limit. The ``dce_rel`` harness checks
progress across refreshes at small timings.

The engine also counts the refreshes it issues, in eight bits that wrap, and
returns the count at ``DceIdxRefreshes``. The recovery routine starts its
release wait again whenever the count moves, so its bound, like the
assertion's, runs from the last refresh. The counter takes a registered copy
of ``ref_done``, which keeps it off the issue decision's path.

``win_req`` is a one-cycle pulse from ``WREQ``. ``win_done`` pulses once when the
window is granted (``granted`` high) or when the grant bound expires
(``granted`` low), at the earliest in the cycle after ``win_req``. The
sequencer looks for it from the second cycle of ``WREQ`` on and relies on
this (asserted). An error while the request is pending withdraws it and no
``win_done`` follows.

Descriptors and captures
~~~~~~~~~~~~~~~~~~~~~~~~

The engine pulses ``desc`` in the cycle it drives a training read, an MPR read
or a leveling pulse onto the PHY side. ``first`` and ``last`` mark the first and
last burst of a group. For a training write, ``wr_data_req`` pulses one cycle
before the WR command appears on ``dfi_phy_cmd_o``, and pattern and compare
drives the write data in the cycle the command appears. The PHY returns one
capture per descriptor, in order. At the capture of a ``last`` descriptor,
pattern and compare pulses ``grp_result`` with the per-bit pass vector (a bit
passes when its clean-burst count reaches the majority threshold), the per-lane
status (leveling feedback or gate status, by the same majority) and the
all-pass and any-pass flags over the active bits. ``bursts_busy`` is high while a
descriptor waits for its capture.

The capture bound comes from ``CAPTURE_TIMEOUT`` on ``cap_timeout_i``, and pattern
and compare keeps a registered copy of it next to the descriptor queue. Index
3 of ``SpacePat`` holds no register, so the bound has no other source. The
queue stamps each descriptor with the cycle of its ``desc`` pulse, which is the
cycle of the command, and compares the age of the head with the bound T in
every cycle. Because the capture port is registered, a capture in cycle c + T
pops its descriptor in c + T + 1, the first cycle in which the age exceeds T.
A head past the bound with no capture in that cycle times out. The queue then
drops every entry, ``cap_err`` follows in c + T + 2 and the checker's ``err``
pulse in c + T + 3. With every entry gone, a capture that comes later finds
no descriptor and is a capture error of its own. ``HeadWithinBound_A`` checks
that no head outlives c + T + 1. It is left out while descriptors that were
queued before a change of the bound still wait, because a new bound applies
to them at once.

Edge unit
~~~~~~~~~

``edge_start`` pulses with a ``sweep_mode_e`` and ``track_start`` pulses for a
tracking pass. The edge unit raises ``owner_o`` for the whole pass, issues its
own groups and setting writes, and pulses ``done_o`` at the end, which is the
``EvSweep`` event. ``tick_o`` pulses at every tracking interval.

Each pass takes the lane mask in its start cycle and keeps it to the end, so a
write to ``EdgeIdxLaneMask`` while a pass runs applies from the next one. The
unit keeps one copy for sweeps and one for tracking passes. The sweep copy
sets the point and restore writes, the accumulators that a point updates and
the Vref comparison. A resumed sweep uses the copy of its start even when the
mask was written while it was paused. The tracking copy sets the probe and
move writes and the vote counters that a pass commits. A lane outside the
sweep copy is neither written nor cleared, so its result registers keep the
values of the last sweep that included it. The probe offset loads of
``EdgeIdxControl`` bits 2 and 3 act at once and use the mask as written.

A sweep can be paused at a point boundary, so that the microcode can leave a
mode in which DDR4 forbids refresh and let the engine pay back the owed
refreshes. Writing bit 0 of ``EdgeIdxControl`` asks for a pause. The unit
finishes the point under way and takes its group result, then restores the
swept delays as at the end of a sweep, drops ``owner_o``, sets the
paused flag and pulses ``done_o``. Live equals committed again, so the mode
can be left cleanly. Writing bit 1 resumes: the unit raises ``owner_o`` in
the cycle after the write and carries on from the next tap with every
per-bit and per-lane accumulator as it was. The sweep then ends with
``done_o`` as usual. A paused sweep reads as not busy. The configuration
registers must not be written while a sweep is paused, because the resumed
sweep reads them again.

The unit drops a request it cannot take. A pause request that arrives during
the last point, or while the sweep finishes, ends nothing early, and the
sweep ends normally with the paused flag low. That is why the microcode
reads the flag after ``EvSweep`` and does not assume that its request was
taken. Tracking passes are short and are never paused. A ``SWEEP`` or a
tracking start while a sweep is paused starts afresh and clears the flag,
and an error aborts a paused sweep (aborted set, paused cleared).

We chose an explicit request over letting the unit watch the refresh-owed
event itself. The sequencer latches ``EvRefOwed`` until a ``WAITE`` takes it,
so an event that fires between two sweeps is still seen, and the microcode
alone knows which sweeps run in a held mode.

======================  =============================  ==================================
Index                   Write                          Read
======================  =============================  ==================================
``EdgeIdxControl``      [0] pause after the current    [0] pause requested and not yet
                        point, [1] resume, [2] load    taken
                        the probe offsets of the
                        mask's bits from the Vref
                        bit results, [3] cut the
                        mask's gate offsets to 63
                        less the lane result's tap
``EdgeIdxMprEntry``     [13:0] MR3 value entering      Same
                        MPR mode, [15] the tracking
                        pass writes the MR3 pair
``EdgeIdxMprExit``      [13:0] MR3 value leaving       Same
                        MPR mode
``EdgeIdxBitOffset0``   [5:0] probe offset of bit b    Same
+ b                     (``EdgeIdxProbeOffset``
                        writes every bit)
``EdgeIdxLaneOffset0``  [5:0] gate probe offset of     Same
+ l                     lane l (``EdgeIdxGateOffset``
                        writes every lane)
``EdgeIdxStatus``       Ignored                        [0] busy, [1] tracking, [2] last
                                                       pass aborted, [3] sweep paused,
                                                       [7:4] last sweep mode
======================  =============================  ==================================

Patch manager
~~~~~~~~~~~~~

``fetch_en_i`` and ``fetch_addr_i`` read the active bank, with data one cycle
later. ``swap_o`` pulses in the cycle the banks flip. The sequencer flushes
fetch and decode in the next cycle and refetches from the PC after its
waiting instruction. The swap happens only when ``seq_safe_i`` (waiting on
events at call depth zero, PC in the ROM, no recovery under way),
``win_idle_i`` and ``wb_empty_i`` are all high.

``swap_o`` is combinational from the state register and those three inputs,
so it is high in the last cycle of the old mapping and the banks and CAM flip
at the end of it. ``cam_result_o`` is combinational from ``cam_key_i``.
Everything else leaves the manager from a flop, and ``evt_o`` pulses one cycle
after the cycle it reports.

The patch window answers every access in the cycle after it first sees it.
The window takes the shadow RAM port ahead of verification, which simply skips
that cycle. Verification streams image words 0 to WORDS − 1 and then the 32
CAM words into the CRC, one per cycle, and in parallel walks the 16 CAM
entries one per cycle, each compared against every later entry. With an
illegal WORDS no image word is read and the CRC covers the CAM words alone.
The verdict reports the first failing check in the order size, ROM
identifier, version, offset, duplicate address, protected range and CRC.

When two things meet in one cycle, a CANCEL in the swap cycle comes too late
and the swap stands, and a fault or a firmware disable in the swap cycle
leaves redirects off after the swap. ACTIVATE while the shadow is locked is
refused. A write to ``PATCH_CTRL`` with bit 2 set disables redirects, so
firmware writes 0x1 to activate while the current patch stays in use. A
fallback moves an active or rejected state to fallback, and a verifying or
pending state shows it in bits 9 and 10 only.

Events
~~~~~~

``events`` is a vector of one-cycle pulses indexed by ``event_e``. The sequencer
latches them into a pending register. ``WAITE`` ends when a pending event is in
its mask. It takes the lowest-numbered pending event of the mask, clears that
bit and keeps it in ``SeqIdxEvents`` for ``MOVR``. Other pending events of the
mask stay pending and end the next ``WAITE`` that names them. For example a
command and a tracking tick that arrive during one idle wait run the command
first (``EvCmd`` is event 0), and the tick ends the idle wait after the job.
In the same way a refresh-owed event that ends a sweep wait together with
``EvSweep`` stays pending, and the next sweep pauses after its first point.

Registers
~~~~~~~~~

The registers decode each APB transfer in the first cycle that ``psel_i`` is
high, normally the setup cycle, and register the read data and the error
there. A register access therefore completes in its first access cycle. If the
setup cycle fell inside the block reset, the decode happens in the first
access cycle instead and the access gets one wait state. Window accesses are
passed on as ``sub_req_t`` in the access phase, held until the unit's
``ready``, which is also ``pready_o``. A microcode read of ``SpaceRegs`` sees the
register value of its request cycle, so an APB write in that cycle is seen by
the next read. ``cmd_evt_o`` and ``abort_o`` pulse in the cycle after the APB
write.
