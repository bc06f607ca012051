Catalpa-PTS interface specification
===================================

Catalpa-PTS sits between a DDR4 memory controller and the PHY of one 40-bit
channel (four data byte lanes and one ECC lane). It trains the PHY's delay and
Vref codes under microcode and then tracks read DQS drift while the controller
serves traffic. This document specifies everything visible at the ports and
registers of ``cpt_top``, so that the block can be verified from it alone.

All signals are synchronous to ``clk_i`` (400 MHz, the DFI clock at a 1:4 ratio
to the 1,600 MHz DDR4-3200 clock). A "cycle" is one ``clk_i`` cycle.

Build parameters
----------------

===============  =======  ====================================================
Parameter        Default  Meaning
===============  =======  ====================================================
``PatchEnable``  1        Keep the overlay banks, the redirect CAM and the
                          patch manager.
``EccEnable``    1        Keep the fifth (ECC) lane. ``NumLanes`` is 5 or 4 and
                          ``NumBits`` is 8 × ``NumLanes``.
===============  =======  ====================================================

In a build without the patch manager, a fetch from overlay space reads an
illegal word (class ILLEGAL), reads of the patch window return zero and writes
to it return PSLVERR.

Ports
-----

==============================  =====  ========================  ==========================================
Port                            Dir    Width                     Description
==============================  =====  ========================  ==========================================
``clk_i``                       in     1                         Clock
``rst_ni``                      in     1                         Block reset, active low, asynchronous
``phy_rst_ni``                  in     1                         PHY settings reset, active low, asynchronous
``psel_i`` … ``pprot_i``        in     APB4                      APB4 request (16-bit address, 32-bit data)
``prdata_o``                    out    32                        APB read data
``pready_o``                    out    1                         APB ready
``pslverr_o``                   out    1                         APB error
``irq_o``                       out    1                         Interrupt, level, active high
``dfi_phymstr_req_o``           out    1                         PHY-master request
``dfi_phymstr_ack_i``           in     1                         PHY-master acknowledge
``dfi_phymstr_type_o``          out    2                         Window type (see DFI)
``dfi_phymstr_state_sel_o``     out    1                         0: banks idle during the window
``dfi_phymstr_cs_state_o``      out    1                         1: the rank takes part
``dfi_phyupd_req_o``            out    1                         PHY update request
``dfi_phyupd_ack_i``            in     1                         PHY update acknowledge
``dfi_phyupd_type_o``           out    2                         Update type, always 0
``dfi_mc_cmd_i``                in     4 × ``dfi_cmd_t``         Controller's command phases 0 to 3
``dfi_phy_cmd_o``               out    4 × ``dfi_cmd_t``         Command phases toward the PHY
``phy_rd_dq_dly_o``             out    ``NumBits`` × 6           Read DQ delay code per bit
``phy_wr_dq_dly_o``             out    ``NumBits`` × 6           Write DQ delay code per bit
``phy_wr_dqs_dly_o``            out    ``NumLanes`` × 6          Write DQS delay code per lane
``phy_rd_gate_dly_o``           out    ``NumLanes`` × 6          Read gate delay code per lane
``phy_rd_vref_o``               out    ``NumLanes`` × 6          Read Vref code per lane
``phy_trn_wrdata_valid_o``      out    1                         Training write data valid
``phy_trn_wrdata_o``            out    8 × ``NumBits``           Training write data, beat-major
``phy_wl_pulse_o``              out    1                         Write-leveling DQS pulse request
``phy_cap_valid_i``             in     1                         Capture valid
``phy_cap_data_i``              in     8 × ``NumBits``           Captured burst, beat-major
``phy_cap_gate_i``              in     ``NumLanes``              Read gate status per lane
==============================  =====  ========================  ==========================================

A ``dfi_cmd_t`` phase carries ``cs_n``, ``act_n``, ``address[17:0]``, ``bg[1:0]``,
``ba[1:0]``, ``cke``, ``odt`` and ``reset_n``. Bit ``b`` of lane ``l`` is
bit ``8 l + b`` of every per-bit port, and beat ``k`` of a burst is index ``k`` of
the beat dimension.

Resets
------

The two resets are independent.

``phy_rst_ni`` resets everything, including the live and committed PHY
settings (every code to 0). Its assertion takes effect at once. Its release is
synchronized: the PHY settings leave reset on the second rising edge of
``clk_i`` after the release, and the rest of the block, whose reset follows
them, on the sixth.

``rst_ni`` resets everything except the PHY settings. Its assertion is
synchronized. From the second rising edge of ``clk_i`` after ``rst_ni`` falls
the settings are isolated (no write, commit or restore of the block reaches
them), on the third edge the live settings take the committed values, and on
the fourth the rest of the block enters reset. Its release is also synchronized and the block
leaves reset on the fourth rising edge after the release. While the block is in
reset, ``pready_o`` is low, ``dfi_phymstr_req_o`` and ``dfi_phyupd_req_o`` are low,
``dfi_phy_cmd_o`` equals ``dfi_mc_cmd_i``, ``irq_o`` is low and no capture is
taken. The codes at the PHY keep the committed values, so a block reset never
disturbs the controller's traffic. A block reset inside a window returns the
bus at once, possibly with the DRAM still in a training mode, so firmware
resets the block only while ``STATUS.WIN_HELD`` is 0, or reinitializes the DRAM
afterwards. Note that the clock must run for ``rst_ni`` to take effect.

The first APB access may start in the first cycle after the block leaves
reset.

APB
---

APB4, 32-bit data, 16-bit byte address. Only word-aligned accesses with all
four strobes set on writes are accepted. Register accesses complete with no
wait states. Accesses to the patch window and the result window may insert
wait states. PSLVERR is returned, and nothing changes, for:

* an unaligned address or a write with a strobe bit clear,
* an address that holds no register in this build,
* a write to a read-only register or to the result window,
* a shadow-bank write while the shadow is locked (see Patch manager),
* a write of ACTIVATE to ``PATCH_CTRL`` while the shadow is locked,
* any write to the patch window in a build without the patch manager.

``pprot_i`` is ignored.

Register map
~~~~~~~~~~~~

Fields not listed read 0 and ignore writes.

===============  ======================  ======  ===================================================================
Offset           Name                    Access  Fields (reset value)
===============  ======================  ======  ===================================================================
0x000            ``ID``                  RO      0x43505453
0x004            ``HWCFG``               RO      [7:0] minor (0), [15:8] major (1), [16] PatchEnable, [17] EccEnable,
                                                 [20:18] NumLanes
0x008            ``CTRL``                RW      [0] ABORT (write 1 to abort the running job, reads 0),
                                                 [1] TRACK_ENABLE (0)
0x00C            ``CMD``                 RW      [15:0] command code (0). A write raises the command event.
0x010            ``STATUS``              RO      [15:0] microcode status, [16] HALTED, [18:17] WIN_KIND
                                                 (0 training, 1 tracking, 2 update, 3 none),
                                                 [19] WIN_HELD, [31:20] sequencer PC
0x014            ``IRQ_STATUS``          RW1C    [11:0] sticky interrupt causes (0)
0x018            ``IRQ_ENABLE``          RW      [11:0] cause enables (0)
0x01C            ``UCODE_IRQ``           RO      Last interrupt-cause word written by the microcode (0)
0x020            ``RETRY_LIMIT``         RW      [7:0] (3)
0x024            ``ERR_LIMIT``           RW      [7:0] (4)
0x028            ``CFC_TIMEOUT``         RW      [15:0] block timeout bound in cycles, 0 disables (256)
0x02C            ``WAIT_LIMIT``          RW      [23:0] longest event wait in cycles, 0 disables (262144)
0x030            ``TRACK_INTERVAL``      RW      [23:0] cycles between tracking events (5000)
0x034            ``TRACK_GRANT_BOUND``   RW      [15:0] grant bound of a tracking window (64)
0x038            ``TRACK_PROBE_BURSTS``  RW      [7:0] MPR reads per tracking probe, 0 acts as 1 (4)
0x03C            ``TRACK_HYSTERESIS``    RW      [3:0] consecutive votes before a move, 0 acts as 1 (2)
0x040            ``TRACK_SKIP_COUNT``    RO      [15:0] tracking windows skipped at the grant bound, saturating
0x044            ``WIN_COUNT``           RO      [15:0] windows released, saturating
0x048            ``WIN_LEN_MAX``         RO      [15:0] longest window, in cycles in which the block owned the bus,
                                                 saturating
0x04C            ``WIN_LEN_LAST``        RO      [15:0] last window length, saturating
0x080            ``T_RCD``               RW      [7:0] (6)
0x084            ``T_RP``                RW      [7:0] (6)
0x088            ``T_RAS``               RW      [7:0] (13)
0x08C            ``T_RFC``               RW      [9:0], at most ``T_REFI`` − 2 (140)
0x090            ``T_REFI``              RW      [15:0] (3120)
0x094            ``T_CCD_S``             RW      [3:0] (1)
0x098            ``T_CCD_L``             RW      [3:0] (2)
0x09C            ``T_WTR_S``             RW      [5:0] (1)
0x0A0            ``T_WTR_L``             RW      [5:0] (3)
0x0A4            ``T_RTW``               RW      [5:0] (4)
0x0A8            ``T_RTP``               RW      [5:0] (3)
0x0AC            ``T_WR``                RW      [5:0] (6)
0x0B0            ``T_MOD``               RW      [5:0] (6)
0x0B4            ``T_MRD``               RW      [5:0] (2)
0x0B8            ``T_WLMRD``             RW      [5:0] (10)
0x0BC            ``T_WLO``               RW      [5:0] (3)
0x0C0            ``SETTLE``              RW      [3:0] cycles after a setting change before the next burst (4)
0x0C4            ``CMD_PHASE``           RW      [1:0] DFI phase that carries the block's commands (0)
0x0C8            ``REF_OWED_LIMIT``      RW      [3:0] owed refreshes that raise the refresh-owed event (6)
0x0CC            ``CAPTURE_TIMEOUT``     RW      [7:0] last cycle after its command in which a capture is on time,
                                                 see PHY training port (32)
0x0D0            ``TRAIN_ROW``           RW      [16:0] row used by training reads and writes (0)
0x0D4            ``TRAIN_BANK``          RW      [3:0] not used by the block, reads back the value written (0)
0x100 + 4 i      ``PARAM[i]``            RW      32-bit parameter i, i = 0 to 15 (0)
0x200 + 4 c      ``ERR_COUNT[c]``        RO      [15:0] saturating count of error class c, c = 1 to 12 (c = 0
                                                 reads 0)
0x240            ``ERR_FIRST``           RO      [3:0] class, [27:16] PC, [31] logged
0x244            ``ERR_LAST``            RO      Same layout as ``ERR_FIRST``
0x400 + 4 b      ``RD_DQ[b]``            RO      [5:0] live read DQ code of bit b
0x4A0 + 4 b      ``WR_DQ[b]``            RO      [5:0] live write DQ code of bit b
0x540 + 4 l      ``WR_DQS[l]``           RO      [5:0] live write DQS code of lane l
0x560 + 4 l      ``RD_GATE[l]``          RO      [5:0] live read gate code of lane l
0x580 + 4 l      ``RD_VREF[l]``          RO      [5:0] live read Vref code of lane l
0x1000-0x1FFF    patch window            —       See Patch manager
0x2000-0x23FF    result window           RO      Result RAM word ``(offset - 0x2000) / 4``
===============  ======================  ======  ===================================================================

Bits and lanes above the build's ``NumBits`` and ``NumLanes`` hold no register.
The result RAM is not reset, so a word that no job has written reads an
undefined value.

``T_RFC`` must not exceed ``T_REFI`` − 2. A window's release waits for a cycle
in which no refresh is owed and tRFC has run out, and the refreshes that fall
due while owed ones are paid back are paid as well. At the limit the release
has a single cycle to go out, and above it the window may never end. The closer
``T_RFC`` is to the limit, the longer the payback. With n refreshes owed it
takes about n × ``T_REFI`` / (``T_REFI`` − ``T_RFC``) refreshes, ``T_RFC``
cycles apart, which near the limit is many times ``T_REFI``. Every DDR4 device
lies far inside the limit (at the reset values ``T_RFC`` is 140 and ``T_REFI``
3,120).

Interrupts
~~~~~~~~~~

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, driven from a flop. It
changes in the same cycle in which ``IRQ_STATUS`` and ``IRQ_ENABLE`` read the
new value. A cause sets its bit and the bit stays set until firmware writes 1
to it. A cause that fires in the same cycle as the write that clears it stays
set.

===  =================  ============================================================
Bit  Cause              Set when
===  =================  ============================================================
0    JOB_DONE           The microcode writes an interrupt-cause word with bit 0 set
1    JOB_FAILED         The microcode writes an interrupt-cause word with bit 1 set
2    FATAL              The sequencer halts
3    CHECKER            A control-flow error (class 1 to 8) is detected
4    PATCH_VERIFIED     A patch passes verification
5    PATCH_REJECTED     A patch fails verification
6    PATCH_SWAPPED      The banks swap
7    PATCH_FALLBACK     Redirects are disabled after a fault in patched code
8    TRACK_SKIP         A tracking window is skipped at its grant bound
9    REF_OWED           The owed-refresh count reaches ``REF_OWED_LIMIT``
10   CAPTURE_ERR        A capture error is detected
11   DFI_ERR            A DFI protocol error is detected
===  =================  ============================================================

Microcode status and interrupt-cause words pass through the write buffer
behind the results written before them, so firmware that sees JOB_DONE can
read every result of that job in the same cycle. The job's window may still
be held for a few hundred cycles after JOB_DONE, while its release runs out
the DRAM timings, so firmware that wants to reset the block waits for
``STATUS.WIN_HELD`` to clear.

DFI
---

Windows
~~~~~~~

The block borrows the bus in windows of three kinds.

========  ===========================================================  ==============================
Kind      Handshake                                                    Allowed inside
========  ===========================================================  ==============================
Training  ``dfi_phymstr_req_o`` with type 3, state_sel 0, cs_state 1    DRAM commands, setting writes
Tracking  ``dfi_phymstr_req_o`` with type 0, state_sel 0, cs_state 1    DRAM commands, setting writes
Update    ``dfi_phyupd_req_o`` with type 0                              Setting writes only
========  ===========================================================  ==============================

A request rises when the microcode executes ``WREQ`` and stays high until the
acknowledge is seen or until the request's grant bound expires. The bound is
counted in cycles from the ``WREQ``, so the request is high for at most that
many cycles, and a bound of 0 gives up without raising the request. A
``WREQ`` made while a granted window's release is queued waits for that window
to end, and its bound is counted from the end of the window. A ``WREQ`` made
while a window is granted with no release queued is a WINDOW error. At the bound the request
falls, the attempt is counted as skipped (tracking attempts also count in
``TRACK_SKIP_COUNT``), and an acknowledge in the very cycle the request falls
is ignored. An acknowledge in the last cycle before the bound is a grant. No
new request rises while the previous acknowledge is still high. The type and
select outputs are valid while the request is high and hold their value
otherwise.

A window ends when the microcode's release reaches the head of the command
queue and every command queued before it has been issued, every owed refresh
has been paid, the timings that gate the controller's next command (tRFC,
tRP, tMOD, tMRD, tWR, tRTP, tWTR, tWLO) and SETTLE since the last setting
change have run out, no training burst waits for its capture, and the live settings equal
the committed ones. At release every bank is precharged and the request falls.
A request withdrawn at its bound or at an error gives no window.

The settings are frozen from the cycle in which ``WREL`` executes until the
window has ended. A setting write of the microcode in that span is a WINDOW
error, and the edge unit starts no setting write in it. SETTLE is counted
from the last change of any code, the restore after an error included, so the
controller always gets at least ``SETTLE`` cycles of stable codes before the
request falls. The microcode therefore puts every setting write of a window,
and the SETC that commits them, ahead of its ``WREL``.

Command port
~~~~~~~~~~~~

While the block does not own the bus, ``dfi_phy_cmd_o`` equals ``dfi_mc_cmd_i``
combinationally, with no added latency. The block owns the bus from the cycle
after the phymstr acknowledge is seen until the cycle the request falls at
release. While it owns the bus, the controller must drive deselect
(``cs_n`` high) on every phase. A phase with ``cs_n`` low is a DFI protocol
error (class DFI). During an update window the block never drives commands.

The block issues at most one command per cycle, on phase ``CMD_PHASE``, and
deselect on the other phases, with ``cke``, ``reset_n`` high and ``odt`` low.
Its commands follow the DDR4 truth table: ``act_n`` low with the row on
``address`` for ACT, and otherwise ``address[16:14]`` carrying RAS_n, CAS_n and
WE_n (MRS 000, REF 001, PRE and PREA 010 with ``address[10]`` 0 and 1, WR 100,
RD 101). ``bg`` and ``ba`` carry the bank, or the mode register number for
MRS with the value on ``address[13:0]``. Training reads and writes use row
``TRAIN_ROW``, and burst k of a group (k = 0 for the first) uses column 8 k on
``address[9:0]``, so the reads of a group find the bursts that a write group
of the same length stored. Burst 128 of a longer group wraps to column 0. MPR
reads use column 0. After a leveling pulse, the next pulse and any MRS wait
``T_WLO`` cycles.

During a training window the block refreshes at the grant and then every
``T_REFI`` cycles, precharging open banks first, except while the microcode's
refresh hold is set. While the hold is set, refreshes are owed, up to eight.
The ninth tick raises a REFRESH error and is dropped, so the DRAM ends that
window one refresh short of the controller's count. Owed refreshes are paid
back, ``T_RFC`` apart, as soon as the hold clears. A tracking or update
window contains no refresh. If the sequencer halts while it owns the bus,
the block still refreshes every ``T_REFI`` cycles unless the hold is set.

PHY training port
-----------------

The PHY settings are driven from flops and change only inside a granted
window, never after the window's ``WREL``. A setting write never happens while a training burst waits for its
capture, and the block issues no training burst for ``SETTLE`` cycles after a
setting change. The one exception is the restore after a detected error, which
happens in the next cycle whatever is outstanding, because the captures of
bursts issued before the error are discarded. The PHY needs at most 8 cycles to settle (``SETTLE`` ≤ 8).

For a training write, ``phy_trn_wrdata_valid_o`` and ``phy_trn_wrdata_o`` are
presented in the cycle the WR command appears on ``dfi_phy_cmd_o``. The PHY
applies the write latency. For a write-leveling pulse, ``phy_wl_pulse_o`` is
high for one cycle and no command is driven.

The PHY returns exactly one capture for every training read, MPR read and
leveling pulse, in issue order, with ``phy_cap_valid_i`` high for one cycle, at
most 24 cycles after the command or pulse. A capture carries the 8 beats of
the burst and the per-lane gate status. For a leveling pulse, every DQ of a
lane carries the DRAM's sample of CK in beat 0, and the block takes the
majority (5 or more of the 8 bits) as the lane's sample.

The block takes the captures in order, each for the oldest command still
waiting. With T the value of ``CAPTURE_TIMEOUT``, a command that appears on
``dfi_phy_cmd_o`` (or a pulse on ``phy_wl_pulse_o``) in cycle c has its capture
on time if ``phy_cap_valid_i`` is high for it in any cycle up to and including
c + T. A capture in cycle c + T + 1 or later is late. A late or missing
capture is a capture error (class CAPTURE), and so is a capture with no
command outstanding. The error is the same whether the capture comes late or
never:

==============  ==================================================================
Cycle           Event
==============  ==================================================================
c               The command or leveling pulse
c + T           Last cycle in which its capture is on time
c + T + 1       No capture has come, and the command has timed out
c + T + 4       ``IRQ_STATUS.CAPTURE_ERR`` is set, so a read of it whose setup cycle is
                this one or later returns 1, and ``irq_o`` is high if the cause is
                enabled
==============  ==================================================================

For example, with T = 32 an MPR read in cycle 100 may be captured up to
cycle 132, and if it is not, ``irq_o`` rises in cycle 136. A lost capture
shows at the last command of its burst train, because each later capture is
taken for the command ahead of it. When the capture of the second of four MPR
reads is lost, the fourth read times out, and c is the cycle of the fourth
read.

A timeout drops the command from the block's queue together with every
command behind it, so their captures are not discarded as after other
errors. A capture that comes afterwards for any of them finds no command
outstanding and is a capture error of its own, counted in ``ERR_COUNT[9]``.
A capture in cycle c + T + 1 is counted but raises no second error, because
it is seen while the first one is raised. A later one raises a new error,
which the recovery handles like any other.

Firmware keeps T at or above the PHY's capture latency and writes
``CAPTURE_TIMEOUT`` only while no job runs, because a new value applies at once
to the commands already waiting. A value below the capture latency makes
every command time out and every capture come late, so no job can complete,
and the job ends failed at ``RETRY_LIMIT`` or ``ERR_LIMIT`` as after any
repeated error. T = 0 times out every command.

Microcode
---------

Word format
~~~~~~~~~~~

A microcode word is 32 bits. Bit 31 is even parity (the XOR of all 32 bits is
0). Bits 30:26 are the opcode. The PC is 12 bits: 0x000 to 0x7FF address the
ROM and 0x800 to 0x9FF the active overlay bank. The reset vector is 0x000 and
the recovery vector 0x004.

======  ===========  ==========================================================================
Opcode  Mnemonic     Operation
======  ===========  ==========================================================================
0x01    SIGD         Header: [15:0] distance d
0x02    SIGS         Header: [15:0] signature S, [25:16] body length L (block end included)
0x03    SIGA         Header: [15:0] adjusting word A
0x04    ALU          rd[25:22] = rs[21:18] op rt[17:14], op in [3:0]
0x05    ALUI         rd = rs op imm[13:0] (zero-extended), op in [17:14]
0x06    LI           [21] 0: rd = imm[15:0]; 1: rd[31:16] = imm[15:0]
0x07    MOVR         r[25:22] = unit register [15:0]
0x08    MOVW         unit register [15:0] = r[25:22]
0x09    RRD          rd[25:22] = result[rs[21:18] + offset[7:0]]
0x0A    RWR          result[rs + offset] = rt[17:14]
0x0B    STAT         [25:24] 0 status, 1 interrupt cause; [23] job end; [22] register; rs[21:18]; imm[15:0]
0x0C    MRS          [25] register; MR number [24:22]; rs[21:18]; value [13:0]
0x0D    DCMD         kind [25:22] (0 ACT row=rs[17:14], 1 PRE, 2 PREA, 3 REF, 4 hold, 5 unhold); bank [21:18]
0x0E    GRP          kind [25:24] (0 read, 1 write, 2 MPR read, 3 leveling pulse); [23] register; rs[21:18];
                     bank [17:14]; count [7:0]
0x0F    LOOP         counter [25:24] = imm[15:0] or rs[21:18]
0x10    SETC         Arm a commit of the PHY settings at the next checkpoint
0x11    WREL         Queue the window release
0x12    SWEEP        Start a sweep, mode [25:22] (0 leveling, 1 gate, 2 read eye, 3 write eye)
0x13    TRACK        Start a tracking pass
0x17    HALT         Stop (block end)
0x18    JMP          PC = target[11:0] (block end)
0x19    BR           if cond[25:22] then PC = target (block end)
0x1A    BLC          counter[21:20] -= 1; if not zero then PC = target (block end)
0x1B    CALL         push PC + 1, PC = target (block end)
0x1C    RET          PC = pop (block end)
0x1D    WAITT        wait imm[20:0] or rs[24:21] cycles (block end, waiting)
0x1E    WAITE        wait for a pending event in mask [7:0]; [25] idle wait (block end, waiting)
0x1F    WREQ         request window kind [25:24], bound imm[15:0] or rs[21:18] (block end, waiting)
======  ===========  ==========================================================================

Opcodes 0x00, 0x14, 0x15 and 0x16 are undefined. The exact field positions are
the structures ``insn_*_t`` of ``cpt_pkg``. ALU operations: 0 ADD, 1 SUB, 2 AND,
3 OR, 4 XOR, 5 SHL, 6 SHR, 7 MOV (rd = rs), 8 CMP (flags of rs − rt only),
9 MIN, 10 MAX (signed). Every ALU operation but MOV sets Z (result zero) and
N (rs < rt, signed, for SUB and CMP, result bit 31 otherwise). ALUI uses the
same operations with the zero-extended immediate as the second operand.
``BLC`` on a counter of 0 wraps it to 0xFFFF and branches. ``WAITT n`` waits at
least 2 cycles. Branch conditions: 0 Z,
1 not Z, 2 N, 3 not N, 4 every active bit passed in the last group, 5 not 4,
6 any bit passed, 7 none passed, 8 the last window request was granted, 9 not
granted. Events: 0 command, 1 tracking interval, 2 sweep or tracking pass done
or sweep paused, 3 group done, 4 refresh owed, 5 bank swap.

The block-ending words JMP, BR, BLC, CALL, RET, HALT and WAITE carry a tag in
bits [19:12], which the assembler sets to bits [7:0] of the signature S of the
block that the word ends. The tag takes part in the parity like every other
bit.

A WAITE with bit 25 set is an idle wait. It is the only wait that may last
forever, so it is legal only at a PC inside the protected ROM range (the
assembler's ``.protected`` range, ``ProtLo`` to ``ProtHi`` of the generated
ROM package). Every other WAITE must see an event of its mask within
``WAIT_LIMIT`` cycles. The ROM's idle loop is the only user of idle waits.

Blocks and signatures
~~~~~~~~~~~~~~~~~~~~~

Every basic block starts with SIGD, SIGS and SIGA and ends with exactly one
block-ending instruction. On entering block j after block i, the checker
forms s = Sreg ⊕ Areg ⊕ d_j, compares s with S_j and loads Sreg = S_j and
Areg = A_j. This is the check of "Control Flow Checking and Recovering by
Compiler Signatures and Hardware Checking", section 2, with the adjusting
words solved per class by the assembler (see the microcode document). A CALL
pushes (Sreg, Areg) and clears both, a RET pops them, and entering a vector
clears both and the stack.

Control-flow checks
~~~~~~~~~~~~~~~~~~~

=====  ===========  ===========================================================  ==========================================================================
Class  Name         Detected                                                     When
=====  ===========  ===========================================================  ==========================================================================
1      SIGNATURE    s differs from S on block entry                              Compared at SIGS, 3 cycles after the branch executes; raised 1 cycle later
2      ENTER_EXIT   A header word inside a body, a body word where a header is   When the word is decoded
                    due, header words out of order
3      BLOCK_LEN    Body count differs from L at the block end, the tag of a     At the block end or the redirect
                    block-ending word differs from Sreg[7:0], or at a
                    mid-block redirect the count differs from the entry's block
                    offset or Sreg differs from its source signature
4      TIMEOUT      No signature check for ``CFC_TIMEOUT`` counted cycles, or    When the count reaches the bound
                    a WAITE that is not an idle wait has waited ``WAIT_LIMIT``
                    cycles
5      STACK        Call or signature stack overflow or underflow, or a depth    At CALL or RET, or any cycle
                    mismatch between the two
6      PARITY       Bad word parity                                              At decode
7      ILLEGAL      Undefined opcode, a fetch outside the ROM and the active     At decode
                    overlay, or an idle WAITE outside the protected ROM range
8      WINDOW       A setting write or DRAM command without a window that        At execute
                    allows it, a setting write after the window's WREL, or more
                    than 16 write-buffer entries (results, status and interrupt
                    causes together) in one block
9      CAPTURE      Capture without a command, or capture timeout                When seen
10     DFI          Controller command while the block owns the bus              When seen
11     REFRESH      Ninth owed refresh When seen
12     ABORT        Firmware wrote ``CTRL.ABORT``                                When written
=====  ===========  ===========================================================  ==========================================================================

The timeout counter restarts at every signature check and holds while a
waiting instruction waits and while the sequencer stalls on another unit.
Firmware sets ``CFC_TIMEOUT`` at least two above the assembler's
longest-block figure, because a taken branch at a block end adds two refill
cycles before the next signature check.
Each wait has a bound of its own: WAITT its count, WREQ its grant bound, and
a WAITE that is not an idle wait ``WAIT_LIMIT``, counted from the cycle the
wait begins. The reset value of ``WAIT_LIMIT`` lies far above the longest
event wait of the ROM's jobs at the specification's limits (a sweep with its
refresh payback and a withheld grant included).

The tag of a block-ending word is compared with Sreg when the word leaves
decode for execute. It catches a PC that lands on the block-ending word of
another block at the same body position, which the body count cannot see,
for example a wrong CALL, which would otherwise be caught only after the
subroutine returns.
Detection latency is counted from the first cycle in which the fetched path
departs from the fault-free path.

Errors and recovery
~~~~~~~~~~~~~~~~~~~

In the cycle after an error is detected, the live PHY settings are restored
from the committed ones, uncommitted write-buffer entries are dropped, the
sequencer's pipeline and stacks are cleared, queued DRAM commands not yet
issued are dropped (issued bursts finish and their captures are discarded), a
pending window request is withdrawn, a sweep or tracking pass is aborted, and,
when the error is a control-flow class (1 to 8) and the running job has
fetched from the overlay since it started, redirects are disabled and
PATCH_FALLBACK is raised. The sequencer then runs the recovery routine from
the ROM, which restores the DRAM mode registers if the block owns the bus,
releases the window, and waits until the window has ended. It then retries
the job from the step recorded in its last committed progress record, up to
``RETRY_LIMIT`` times, ends it as failed after that, and halts after
``ERR_LIMIT`` consecutive errors without a completed job. The halt comes only
after the release. The count restarts when a report that carries the job end
is committed. Every DONE or FAILED report of a job (reasons 1 to 5) carries
it, and the job 0 report and the reason-6 report do not. Errors of classes 9
to 12 never cause a fallback, and ABORT is not counted as a fault.

An error that comes before a job has committed its first progress record (for
example just after the idle wait took the command) leaves no job to retry. The
recovery routine then reports job 0 as failed with reason 4, so every command
gets a status, and firmware issues the command again. An error in a tracking
pass is not reported this way, because the next tracking interval runs the
pass again. The pass counts from the checkpoint at which its routine's first
block is entered, so an error in the few cycles between the idle wait and that
checkpoint, or in its very cycle, is reported as job 0, as an error in the
idle loop is.

Checkpoints
~~~~~~~~~~~

A checkpoint is a passing signature check, or the completion check of a block
that ends with a waiting instruction, before the wait begins. Every checkpoint
commits the write-buffer entries written before it. The PHY settings are
committed only at the first checkpoint after a ``SETC``, so trial settings of a
sweep or a tracking probe never become the recovery point. After any detected
error the PHY settings equal the settings at the last commit. An error
detected in the cycle of a checkpoint wins, and that checkpoint commits
nothing.

Write buffer and result RAM
---------------------------

Results, status words and interrupt-cause words pass through a 16-entry
buffer in front of the 256-word result RAM. Committed entries drain one per
cycle in order. A microcode read of a result returns the youngest buffer entry
for that address or the RAM word. APB reads of the result window see the RAM
only.

Patch manager
-------------

The patch window holds the shadow bank, the shadow CAM, the patch header and
the control and status registers. Offsets are from 0x1000.

=============  ========================  ======  ==========================================================
Offset         Name                      Access  Fields
=============  ========================  ======  ==========================================================
0x000          ``PATCH_CTRL``            RW      [0] ACTIVATE (write 1), [1] CANCEL (write 1), [2] REDIRECT_OFF (write 1 to disable redirects, reads 1 while disabled)
0x004          ``PATCH_STATUS``          RO      [3:0] state, [7:4] reject cause, [8] active bank,
                                                 [9] redirects enabled, [10] fallback, [11] shadow locked
0x008          ``PATCH_VERSION``         RW      Shadow header version
0x00C          ``PATCH_ROM_ID``          RW      Shadow header ROM identifier
0x010          ``PATCH_WORDS``           RW      [31:0] shadow header word count, 1 to 512
0x014          ``PATCH_CRC``             RW      Shadow header expected CRC-32
0x018          ``PATCH_ACTIVE_VERSION``  RO      Version of the active patch, 0 after reset
0x01C          ``PATCH_CRC_SEEN``        RO      CRC-32 computed by the last verification
0x100 + 8 i    ``CAM_LO[i]``             RW      [0] valid, [11:1] ROM address, [20:12] overlay offset
0x104 + 8 i    ``CAM_HI[i]``             RW      [7:0] block offset, [23:8] source signature
0x800 + 4 k    ``IMAGE[k]``              RW      Shadow image word k, k = 0 to 511
=============  ========================  ======  ==========================================================

After reset every patch register reads 0 except ``PATCH_CTRL`` and
``IMAGE[k]``. ``PATCH_CTRL`` reads 0x4, because redirects are off until the
first swap. The image is a RAM that is not reset, so it reads what it held
before the reset. ACTIVATE and CANCEL read 0.
Offsets of the window that hold no register return PSLVERR.

States: 0 idle, 1 verifying, 2 pending, 3 active, 4 rejected, 5 fallback.
Reject causes, in the order they are checked: 7 size, 2 ROM identifier,
3 version, 4 offset outside the image, 5 two entries with one ROM address,
6 entry inside the protected ROM range, 1 CRC.

Firmware writes the image, the CAM entries and the header into the shadow
bank, then writes ACTIVATE. The manager computes the CRC-32 (the reflected
IEEE 802.3 polynomial with initial value and final XOR of all ones, as
zlib's ``crc32``) over image words 0 to WORDS − 1 followed by the 16 pairs
(``CAM_LO``, ``CAM_HI``), each word taken as four bytes, least significant first.
A patch passes when the CRC matches, the ROM identifier equals the ROM's, the
version is greater than the active version, every valid entry's overlay
offset is below WORDS, no two valid entries share a ROM address, and no entry
lies in the protected ROM range. A pass raises PATCH_VERIFIED and the state
becomes pending. A failure raises PATCH_REJECTED with its cause and unlocks
the shadow.

From ACTIVATE until the swap, or until firmware writes CANCEL, every shadow
write returns PSLVERR and changes nothing. CANCEL returns a verifying, pending
or rejected state to active when a swapped-in patch is in use, to fallback
when its redirects are off, and to idle when no patch has been swapped in,
which unlocks the shadow. In the other states it does nothing.

A pending patch swaps in at the next safe point: the sequencer waits on
events at call depth zero with its PC in the ROM, no window is requested or
granted, and the write buffer is empty. Both banks flip in one cycle and the
fetch stages are flushed, so a routine that is mid-call when the swap is
requested finishes on the old bank. The active bank is never written.

When the fetch PC equals a valid active entry's ROM address, the overlay word
at the entry's offset is fetched instead. An entry with block offset 0
replaces a whole block. An entry with a larger block offset enters the overlay
from the middle of a block: the checker requires that exactly that many body
words of the source block have executed and that Sreg equals the entry's
source signature.

Where requests meet
-------------------

=========================================================  ===================================================================
Case                                                       Outcome
=========================================================  ===================================================================
APB write to ``PARAM[i]`` or ``CMD`` in the cycle the        The microcode reads the old value
microcode reads it
APB read of a result address while the buffer drains to    The read returns the RAM word before or after the drain; both
it                                                         are committed values of that address
Microcode read of an address with a buffer entry           The youngest buffer entry wins over the RAM
``CMD`` written while a job runs                           The command event stays pending and is taken at the next idle wait
``CTRL.ABORT`` during a swap                               The swap completes; the abort then takes the recovery path
``CTRL.ABORT`` while no job runs                           The recovery path reports a failed job 0 (reason 5)
Tracking interval during a firmware job                    The tracking event stays pending and is taken at the next idle wait
Tracking interval and ``CMD`` end the same idle wait       The command's job runs first. The tracking event stays pending
                                                           and the pass runs at the next idle wait
Setting write in the cycles around a ``WREL``              A write executed before the ``WREL`` lands and the release waits
                                                           ``SETTLE`` after it; a write executed with or after it is a
                                                           WINDOW error
Lane mask written while a sweep runs                       The sweep keeps the lanes enabled at its start; the new mask
                                                           applies from the next sweep
Shadow write in the swap cycle                             Refused with PSLVERR (the shadow is locked until the swap ends)
Interrupt cause fires while firmware clears it             The cause stays set
Two error sources in one cycle                             One error is raised with the highest-priority class; each source
                                                           is counted
=========================================================  ===================================================================
