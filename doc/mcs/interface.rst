Scheduler interface specification
=================================

``cpt_mcs_top`` is the DDR4 memory controller of the drive's map-cache channel:
one rank of five x8 DDR4-3200 devices, 32 data bits and 8 ECC bits, four bank
groups of four banks, 1,024 columns and 64K or 128K rows. It takes tagged
32-byte requests from the SoC, reorders them for bank and row locality,
protects every beat with a SECDED code and keeps the DRAM refreshed. Toward
the PHY it is the controller side of DFI at a 1:4 ratio, so its command port
connects directly to the controller port of Catalpa-PTS, and it grants
Catalpa-PTS's PHY-master and update windows.

Everything here is seen at the ports or in the registers. Types and encodings
come from ``cpt_mcs_pkg`` (``rtl/mcs/cpt_mcs_pkg.sv``). All figures in cycles
are cycles of ``clk_i``.

Ports
-----

============================  =====  ====================  ==================================================
Port                          Dir    Type or width         Meaning
============================  =====  ====================  ==================================================
``clk_i``                     in     1                     400 MHz controller clock, also the DFI and APB clock
``rst_ni``                    in     1                     Asynchronous active-low reset
``psel_i``                    in     1                     APB select
``penable_i``                 in     1                     APB enable
``pwrite_i``                  in     1                     APB write
``paddr_i``                   in     12                    APB byte address, word aligned
``pwdata_i``                  in     32                    APB write data
``pstrb_i``                   in     4                     APB write strobes (ignored, writes are whole words)
``pprot_i``                   in     3                     APB protection (ignored)
``prdata_o``                  out    32                    APB read data
``pready_o``                  out    1                     APB ready
``pslverr_o``                 out    1                     APB error
``irq_o``                     out    1                     OR of the enabled interrupt causes
``req_valid_i``               in     1                     Host request valid
``req_ready_o``               out    1                     Host request ready
``req_i``                     in     ``host_req_t``        write, id[7:0], addr[27:0], data[255:0], mask[31:0]
``rsp_valid_o``               out    1                     Read response valid
``rsp_ready_i``               in     1                     Read response ready
``rsp_o``                     out    ``rd_rsp_t``          id, data[255:0], status
``ack_valid_o``               out    1                     Write acknowledge valid
``ack_ready_i``               in     1                     Write acknowledge ready
``ack_o``                     out    ``wr_ack_t``          id, status
``dfi_cmd_o``                 out    4 × ``dfi_cmd_t``     Command phases 0 to 3
``dfi_wrdata_en_o``           out    4                     Write data enable per phase
``dfi_wrdata_o``              out    4 × 80                Write data per phase, two beats each
``dfi_rddata_en_o``           out    4                     Read data enable per phase
``dfi_rddata_valid_i``        in     4                     Read data valid per phase
``dfi_rddata_i``              in     4 × 80                Read data per phase, two beats each
``dfi_phymstr_req_i``         in     1                     PHY-master request
``dfi_phymstr_type_i``        in     2                     PHY-master window type (3 is training)
``dfi_phymstr_state_sel_i``   in     1                     Bank state the PHY expects (0: all idle)
``dfi_phymstr_cs_state_i``    in     1                     Rank taking part
``dfi_phymstr_ack_o``         out    1                     PHY-master acknowledge
``dfi_phyupd_req_i``          in     1                     PHY update request
``dfi_phyupd_type_i``         in     2                     PHY update type
``dfi_phyupd_ack_o``          out    1                     PHY update acknowledge
============================  =====  ====================  ==================================================

A ``dfi_cmd_t`` phase carries ``cs_n``, ``act_n``, ``address[17:0]``,
``bg[1:0]``, ``ba[1:0]``, ``cke``, ``odt`` and ``reset_n``, in the same order
and widths as the controller port of Catalpa-PTS. On the data ports, phase
``p`` carries beats ``2p`` (bits 39:0) and ``2p+1`` (bits 79:40). Within a
beat, bits 31:0 are data and bits 39:32 are the check byte (the ECC device).
Beat ``k`` carries bytes ``4k`` to ``4k+3`` of the 32-byte burst, so bit
``i`` of ``data[255:0]`` is bit ``i mod 32`` of beat ``i / 32``.
``state_sel``, ``cs_state`` and the update type are accepted and not used.

Reset
-----

``rst_ni`` asserts asynchronously and is released through a two-flop
synchronizer, so the block leaves reset on the second rising edge of ``clk_i``
after ``rst_ni`` rises. The first APB access and the first host request may
start in the cycle after that edge.

While the block is in reset:

* ``req_ready_o``, ``rsp_valid_o``, ``ack_valid_o`` and ``pready_o`` are low,
* every phase of ``dfi_cmd_o`` is deselect (``cs_n``, ``act_n`` and
  ``address`` all ones, ``bg`` and ``ba`` zero, ``odt`` low) with ``cke`` and
  ``reset_n`` low,
* ``dfi_wrdata_en_o`` and ``dfi_rddata_en_o`` are low and read data is ignored,
* both acknowledges and ``irq_o`` are low.

Every register takes its reset value, and every queued request, response and
in-flight read is lost. ``CTRL.INIT_DONE`` is 0 after reset, so host requests
are refused until firmware has initialized the DRAM again. The bank state is
unknown after a reset, so the first DRAM command other than a firmware
``WAIT``, ``RESET_N`` or ``CKE`` entry is a precharge-all (see `Firmware DRAM
command queue`_).

A PHY-master or update request that is high in the first cycle out of reset
belongs to a window granted before the reset. The block issues no command and
acknowledges nothing until that request has been low for one cycle.

Host port
---------

Three channels, each valid/ready with a transfer in every cycle where both are
high. ``valid`` never depends on ``ready``, and a payload holds while valid is
high and ready low. ``req_ready_o`` does not depend on ``req_valid_i``.

A request addresses one 32-byte burst. A write carries 256 bits of data and a
byte mask (bit ``j`` enables bits ``8j+7`` to ``8j``). A read ignores data and
mask. Reads are answered on the read response channel and writes on the write
acknowledge channel, each with the request's id. Responses come back in any
order, and the id is only carried, never checked: two requests may share one.

==================  =======================================================
Read status         Meaning
==================  =======================================================
``RspOkay`` 0       Data as written
``RspCorrected`` 1  Data as written, at least one beat was corrected
``RspUncorr`` 2     At least one beat was uncorrectable, or the data was
                    poisoned; the data is not specified
``RspDecodeErr`` 3  Address beyond the configured capacity; data zero
``RspTimeout`` 4    The read was lost on the read path; data zero
==================  =======================================================

A write acknowledge has status ``AckOkay`` (0) or ``AckDecodeErr`` (1).

An address at or above the capacity (``2^27`` bursts with ``CTRL.ROWS_128K``
clear, ``2^28`` with it set) is a decode error. It makes no DRAM access,
is answered at once with the decode error status, counts in
``DECODE_ERRORS`` and raises cause ``DECODE_ERR``.

Ordering point
~~~~~~~~~~~~~~

The ordering point is acceptance, the cycle of the request handshake.

* A write is acknowledged once it is in the write queue, and every request
  accepted after it sees its data.
* A read returns the data of every write to the same burst address accepted
  before it, and of none accepted after it.
* Writes to one address reach the DRAM in acceptance order.
* Requests to different addresses are unordered, and so are their responses.

Flow control
~~~~~~~~~~~~

``req_ready_o`` is low while ``CTRL.INIT_DONE`` is 0, and for a cycle in which
the patrol scrubber takes the intake. It also falls while the request ahead of
it cannot complete: a read that needs a free read entry, a write that needs a
free write entry, a forward or decode error that needs a response slot and the
response array's write port, or a write acknowledge with a full acknowledge
queue (four entries). Every accepted request is answered exactly once.

Address map
-----------

The 28-bit burst address splits into bank group, bank, row and burst column
(the DRAM column is the burst column times eight). ``CTRL.MAP_STREAM`` selects
one of two layouts, and ``CTRL.MAP_HASH`` XORs row bits into the bank bits.

=================================  ===========  ===========  ============  ===========
Layout                             Bank group   Bank         Burst column  Row
=================================  ===========  ===========  ============  ===========
Row, bank, column (MAP_STREAM 0)   addr[10:9]   addr[8:7]    addr[6:0]     addr[27:11]
Streaming (MAP_STREAM 1)           addr[1:0]    addr[10:9]   addr[8:2]     addr[27:11]
=================================  ===========  ===========  ============  ===========

With ``MAP_HASH`` set, the bank group is XORed with ``row[1:0]`` and the bank
with ``row[3:2]``. The streaming layout puts consecutive bursts in different
bank groups, so a sequential stream runs at ``T_CCD_S``. The bank index used
in the registers and logs is ``{bg, ba}``. Row bit 16 is zero unless
``ROWS_128K`` is set. The map must only change while the block is idle
(``STATUS.IDLE``).

Queues and ordering
-------------------

The read queue and the write queue have 16 entries each. A read entry holds a
host read. A write entry holds write data (256 bits) with a host byte mask, a
fill state, a poison mark and a scrub flag. Every entry holds its decoded
address and at most one dependency.

Intake takes one request per cycle through two stages. The request is
registered in the cycle it is accepted (stage 1), and in the next cycle
(stage 2) its address is compared with every valid entry of both queues and
the outcome below is decided and written at the end of that cycle. Requests
leave stage 2 in acceptance order. The youngest earlier entry of an address
is the youngest valid entry of either queue with that burst address.

Outcomes of a read, in order of precedence:

#. Decode error: a response with ``RspDecodeErr``.
#. Forward: the youngest earlier entry is a write entry whose 32 bytes are all
   valid (full host mask, or fill done). Intake copies the entry's data into a
   response slot, with ``RspUncorr`` if the entry is poisoned and ``RspOkay``
   otherwise. No entry and no DRAM read is made. Forwarding from an entry
   whose write command has already issued is allowed while the entry is valid.
#. New read entry, dependent on the youngest earlier entry if there is one.

Outcomes of a write:

#. Decode error: an acknowledge with ``AckDecodeErr``.
#. Merge: the youngest earlier entry is a write entry whose write command has
   not been picked and that is not a write-command candidate of the picker in
   this cycle (see `Intake and picker in one cycle`_). The new bytes replace
   the entry's bytes under the new mask and the masks are ORed. A merge that
   makes the host mask full clears the poison mark.
#. New write entry, dependent on the youngest earlier entry if there is one.
   With a full mask it is an ordinary write; otherwise it needs a fill.

Every write is acknowledged with ``AckOkay`` when it merges or takes an entry.

Dependencies and issue
~~~~~~~~~~~~~~~~~~~~~~

The entries of one address form a chain in acceptance order. An entry is
eligible only after the entry it depends on has issued. A read entry issues
when its read command is picked, and is freed then. A write entry issues when
its write command is picked, or when a scrub entry retires without a write; it
is freed once its data has been read out for the DFI, or at retirement. A
dependency gates both the fill read and the write of a write entry. Because
each entry depends only on an older one, the chain cannot deadlock, and
because reads are in the chain, a later write never passes an earlier read of
its address.

An entry is urgent while another entry depends on it, so a chain always
drains (see `Scheduling`_).

Fill, poison and scrub entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write entry whose host mask is not full needs a fill: a read of its address,
scheduled in the read direction like any other read but holding no response
slot. When the decoded burst returns, its bytes fill every byte that the host
mask does not cover at that moment (host bytes merged while the fill was in
flight win), and the entry becomes an ordinary full write.

* A fill that is uncorrectable, or that the read path answers with time-out,
  while bytes are still missing fills them with what it has and marks the
  entry poisoned, raising cause ``POISON``. If merges have made the host mask
  full by then, the entry stays clean. A poisoned entry is written with every beat's
  check byte XORed with ``0x03``, so later reads of the address see
  ``RspUncorr``.
* A scrub entry is a write entry with an empty mask and the scrub flag. Its
  fill read decides what happens to it. It is written back if the burst had a
  corrected error or if host bytes were merged into it meanwhile. Without
  merged bytes it retires with no write when the burst was clean, uncorrectable
  or timed out. With merged bytes it is an ordinary fill entry and an
  uncorrectable or timed-out fill poisons it.

Intake and picker in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stage 2 of intake in cycle ``t`` reads the queue state as registered at the
start of ``t``, plus the picker's candidate set of ``t``:

* A write entry that is a write-command candidate of the picker in cycle
  ``t`` takes no merge in ``t``; the write takes a new entry in the chain
  behind it. Every write the picker selects in ``t`` is such a candidate, so a
  merge never meets its own pick.
* The dependency of a request in stage 2 in cycle ``t`` names the youngest
  earlier entry as registered at the start of ``t``. If that entry is picked
  in ``t``, the dependency is cleared in cycle ``t+1`` together with every
  other dependency on it, so the new entry is eligible from ``t+2``, as it
  would be if it had been accepted earlier.
* An entry freed in cycle ``t`` (its state at the start of ``t+1`` is free)
  is never the youngest earlier entry of a request in stage 2 in ``t+1``.
  A forward decided in ``t`` reads the entry's data in ``t+1``; the data of a
  freed entry stays in the array until a new request is allocated to it, and
  that allocation writes at the end of its stage 2, so a forward always reads
  the data it was decided on.
* A fill burst and a merge that write one entry in the same cycle: the merge's
  bytes win and the fill writes only bytes outside both masks.
* A read in stage 2 in the cycle a fill of its youngest earlier entry
  completes sees the entry as not yet full and becomes a dependent read entry.
  It then reads the DRAM after the write, with the same result.

The pipeline model (``make model``) checks these rules.

Scheduling
----------

The picker has two stages. Stage 1 computes, for every entry, whether its
next command (activate, precharge, read or write) is allowed in the next cycle
by the bank table and the timers, and registers it. Stage 2 picks at most one
column command (RD or WR) and at most one row command (ACT, PRE, PREA, REF,
MRS, ZQCS or ZQCL) per cycle, for two different banks, and hands them to the
DFI command register. A host read reaches the DFI command port no earlier
than three cycles after its acceptance (stage 1 of intake, stage 2 of intake,
stage 1 of the picker, the pick).

Stage 1 does not see stage 2's pick of the same cycle, so stage 2 masks its
candidates with its own picks of the previous cycle:

* the entry picked, which is never picked twice,
* every command to the bank of a command picked in the previous cycle,
* column commands of the other direction after a column command,
* column commands to the bank group of the last column command while
  ``T_CCD_L`` is above 1, and to any bank group while ``T_CCD_S`` is above 1,
* activates to the bank group of the last activate while ``T_RRD_L`` is above
  1, any activate while ``T_RRD_S`` is above 1, and any activate while the
  last activate was the fourth in the ``T_FAW`` window,
* host reads when the last pick took the last response slot.

Policies:

* Column commands are first-ready first-come: the oldest eligible entry of the
  current direction whose row is open and whose column command is allowed.
  Host reads and fill reads are the read direction, writes the write
  direction. A host read also needs a free response slot; a fill read does not.
* The direction is read until the write queue holds ``WR_HIGH`` entries
  (reset 12) or no read-direction work is queued while writes are, and then
  write until the write queue holds ``WR_LOW`` entries (reset 4) or fewer and
  read-direction work is queued, or no write-direction work is queued. During a
  write drain fill reads are taken too, so a drain of partial writes cannot
  stall. A switch pays ``T_WTR_S`` or ``T_WTR_L`` (write to read) or
  ``T_RTW`` (read to write) through the timers.
* Row commands: the oldest eligible entry of the current direction whose bank
  is closed gets an activate. A bank open on another row is precharged when no
  eligible entry of the current direction hits its open row and one needs
  another row, when its open row has had no column command for ``PAGE_IDLE``
  cycles (reset 64), or as soon as no eligible entry hits its open row with
  ``CTRL.PAGE_CLOSED`` set.
* An entry is urgent when it has been queued ``AGE_LIMIT`` cycles (reset
  256) or another entry depends on it. Only the oldest urgent entry of each
  bank acts as urgent, and only the oldest urgent entry overall sets the
  direction, so two urgent entries of one bank never take turns closing each
  other's row. While an entry acts as urgent, no column command goes to other
  rows of its bank, its bank is precharged if open on another row and then
  activated for it, and, if it is the oldest urgent entry, the direction
  switches to its direction at the next pick.
* A read needs a free response slot, reserved at the pick and freed when the
  host takes the response. Fill and scrub reads need none. At most 32 reads
  are in flight; the picker takes no read while 32 are.

A miss behind a row-hit stream to its bank is therefore issued within
``AGE_LIMIT`` plus the precharge and activate timings. Never two commands go
to one bank in one cycle, and never is one entry issued twice.

Maintenance (refresh, ZQ, the firmware queue and PHY windows) takes the bus
through a hold: while a hold is raised the picker picks no host, fill or scrub
command, and the maintenance unit's own commands take the row command slot.

DFI command port
----------------

Commands follow the DDR4 truth table on each phase.

=========  =========  ===================  =======================================================
Command    ``act_n``  ``address[16:14]``   Other fields
=========  =========  ===================  =======================================================
ACT        0          row bits             ``address[16:0]`` row, ``bg``, ``ba``
RD         1          101                  ``address[9:0]`` column (burst column × 8),
                                           ``address[12]`` 1, ``address[10]`` 0, ``bg``, ``ba``
WR         1          100                  as RD
PRE        1          010                  ``address[10]`` 0, ``bg``, ``ba``
PREA       1          010                  ``address[10]`` 1
REF        1          001
MRS        1          000                  ``bg[0]``, ``ba`` the mode register, ``address[13:0]``
                                           the value (``address[17]`` 0)
ZQCS       1          110                  ``address[10]`` 0
ZQCL       1          110                  ``address[10]`` 1
=========  =========  ===================  =======================================================

``cs_n`` is low for a command. Address bits that the command does not use are
driven high, ``bg`` and ``ba`` zero where unused. ``cke`` and ``reset_n``
carry the levels set through the firmware queue on every phase, deselect
included, and ``odt`` is low (termination comes from the mode registers).
The data mask is not driven because ECC needs full writes.

Phase placement
~~~~~~~~~~~~~~~

A command issued in cycle ``c`` drives DRAM clock ``4c + p`` when placed on
phase ``p``. Row commands go on ``ROW_PHASE``, reads on ``RD_PHASE`` and
writes on ``WR_PHASE``. Firmware chooses the column phases so that a burst
fills one whole controller cycle of DRAM data: ``RD_PHASE = (-RL) mod 4`` and
``WR_PHASE = (-WL) mod 4``, with RL and WL in DRAM clocks. ``ROW_PHASE`` must
differ from both column phases, since a row command and a column command can
issue in one cycle. Reset values (CL 22, CWL 16): ``ROW_PHASE`` 1,
``RD_PHASE`` 2, ``WR_PHASE`` 0.

Timings
~~~~~~~

Every timing register holds the minimum number of cycles between the issue
cycles of two commands. A constraint of ``n`` DRAM clocks from a command on
phase ``pa`` to a command on phase ``pb`` becomes ``ceil((n + pa - pb) / 4)``
cycles, at least 1. Where a register covers several command pairs, it holds
the largest of their values. A value of 1 allows the second command in the
next cycle. The reset values are DDR4-3200 (CL 22, CWL 16, tRCD 22, tRP 22,
tRAS 52, tRC 74, tCCD_S 4, tCCD_L 8, tRRD_S 4, tRRD_L 8, tFAW 34, tWTR_S 4,
tWTR_L 12, tWR 24, tRTP 12, tRFC 560, tREFI 12,480, tMRD 8, tMOD 24, tZQCS
128, tZQCL 512 DRAM clocks) at the reset phases.

=============  ======================  ================================================  =====
Register       Pair                    DRAM clocks                                       Reset
=============  ======================  ================================================  =====
``T_RCD``      ACT to RD or WR         tRCD                                              6
``T_RP``       PRE or PREA to ACT,     tRP                                               6
               REF, MRS, ZQ
``T_RAS``      ACT to PRE              tRAS                                              13
``T_RC``       ACT to ACT, one bank    tRC                                               19
``T_RRD_S``    ACT to ACT, other       tRRD_S                                            1
               bank group
``T_RRD_L``    ACT to ACT, same group  tRRD_L                                            2
``T_FAW``      ACT to the fifth ACT    tFAW                                              9
``T_CCD_S``    RD to RD, WR to WR,     tCCD_S                                            1
               other bank group
``T_CCD_L``    same, same group        tCCD_L                                            2
``T_RTP``      RD to PRE               tRTP                                              4
``T_WR``       WR to PRE               CWL + 4 + tWR                                     11
``T_WTR_S``    WR to RD, other group   CWL + 4 + tWTR_S                                  6
``T_WTR_L``    WR to RD, same group    CWL + 4 + tWTR_L                                  8
``T_RTW``      RD to WR                CL + 4 - CWL + 2                                  4
``T_RFC``      REF to any command      tRFC                                              140
``T_MRD``      MRS to MRS              tMRD                                              2
``T_MOD``      MRS to any other        tMOD                                              7
``T_ZQCS``     ZQCS to any command     tZQCS                                             32
``T_ZQCL``     ZQCL to any command     tZQCL                                             128
``T_REFI``     refresh tick period     tREFI                                             3,120
=============  ======================  ================================================  =====

PREA and REF of a maintenance sequence also wait ``T_RTP`` and ``T_WR``
after the last column command of every bank, and ``T_RAS`` after its last
activate. Timings must only change while the block is idle.

Write data
~~~~~~~~~~

A write command issued in cycle ``c`` puts its burst on ``dfi_wrdata_o`` in
cycle ``c + WR_DELAY`` (reset 4, at least 3), with ``dfi_wrdata_en_o`` high
on all four phases in that cycle and low otherwise. The data is read from the
write data array and encoded on the way, so the entry is freed before its
burst reaches the port. Consecutive write commands give consecutive bursts.

Read data
~~~~~~~~~

A read command issued in cycle ``c`` raises ``dfi_rddata_en_o`` on all four
phases in cycle ``c + RDEN_DELAY`` (reset 14) and pushes a tag into an
in-order in-flight queue of 32. The tag's due cycle is ``c + RD_LATENCY``
(reset 16).

A burst's first beat may arrive on any phase: eight beats on consecutive
phases with ``dfi_rddata_valid_i`` high, starting at phase ``p`` of cycle
``d`` and running into cycle ``d+1`` when ``p`` is above 0. ``d`` is the
burst's arrival cycle. Bursts may follow each other with no gap. The DFI unit
realigns each burst and pairs it with the head tag if ``due <= d <= due +
RD_SLACK`` (``RD_SLACK`` reset 0). The answer is held until the window has
closed, so that a second burst in the window can still be seen. The
response then follows cycle ``due + RD_SLACK`` as it follows the burst at
``RD_SLACK`` 0, where nothing is held.

Read commands of every kind (host, fill and scrub reads) issue at least
``RD_SLACK + 1`` cycles apart. The windows of two reads in flight then never
overlap, and a burst that arrives in the head tag's window can only be the
head's. The rule costs bandwidth only with ``RD_SLACK`` above 0, where
sequential reads can fill at most ``1 / (RD_SLACK + 1)`` of the bus cycles
(half of them at ``RD_SLACK`` 1). At the reset value reads may issue in
every cycle.

Two cases break the pairing:

* A first beat with no tag in flight, or arriving before the head tag's due
  cycle, is a spurious burst (cause ``RD_SPURIOUS``).
* A second first beat in the window of a tag that is already paired shows
  that one of the two bursts is spurious, and the block cannot know which.
  The tag is answered with the time-out status, and the burst counts as
  spurious (cause ``RD_SPURIOUS``).
* A head tag whose cycle ``due + RD_SLACK`` passes with no first beat is a
  lost burst (cause ``RD_TIMEOUT``). A late burst is a lost burst, and it is
  also a spurious one only if it arrives after the discard time.

Either error resynchronizes the read path, because the in-order queue can no
longer pair bursts with tags. The picker takes no read command from the
cycle after the error. Every tag in flight, including one pushed in the error
cycle, is answered with the time-out status, one per cycle, through the
decoders: a host read gets ``RspTimeout``, a fill entry is poisoned and a
scrub entry without host bytes retires. Read data is discarded for
``RD_TIMEOUT`` cycles (reset 64) from the error, which must be at least
``RD_LATENCY + RD_SLACK + 4`` so that every burst of an earlier read falls in
it. Reads resume once the discard time has passed and every tag has been
answered. ``RD_TIMEOUTS`` counts errors, not tags. No request is left without
a response, and no burst reaches a request other than its own. The one
exception is a double fault: a read's burst is lost and a spurious burst
arrives inside that read's window. Only one burst is seen there, so the read
is answered with the spurious burst's data.

For example, with ``RD_SLACK`` 1 and ``RD_LATENCY`` 16, read A issued in
cycle 100 is due in cycle 116 and read B can issue in cycle 102 at the
earliest, due in cycle 118. If A's burst is lost, cycle 117 passes with no
burst and A is found lost. B's burst arrives in cycle 118 inside the discard
time and is dropped, and A and B are both answered with the time-out status.
If A's burst is merely late and arrives in cycle 120, it is dropped in the
same way, and ``RD_TIMEOUTS`` rises by one for the lost burst and not again.
With ``RD_SLACK`` 3, a read due in cycle 466 has the window 466 to 469. If a
spurious burst starts in cycle 466 and the read's own burst in cycle 468, the
second start times the read out, and both bursts are dropped.

ECC
---

Each 40-bit beat is a (40,32) SEC-DED code with odd-weight columns. Check bit
``k`` of a beat is the XOR of the data bits whose column has bit ``k`` set.
Check bit ``k`` itself has column ``1 << k``.

====  ======  ====  ======  ====  ======  ====  ======
Bit   Column  Bit   Column  Bit   Column  Bit   Column
====  ======  ====  ======  ====  ======  ====  ======
0     0x07    8     0x89    16    0x4A    24    0x38
1     0x0B    9     0x51    17    0x32    25    0x58
2     0x13    10    0xA1    18    0xA2    26    0x98
3     0x83    11    0xC1    19    0xC2    27    0x68
4     0x0D    12    0x0E    20    0x1C    28    0xC8
5     0x15    13    0x16    21    0x34    29    0xB0
6     0x25    14    0x26    22    0x64    30    0xD0
7     0x45    15    0x2A    23    0xC4    31    0xE0
====  ======  ====  ======  ====  ======  ====  ======

Each row has weight 12. The syndrome of a beat is the check byte it carries
XORed with the check byte computed from its data. A zero syndrome is clean.
A syndrome equal to a column is a single-bit error in that bit, which is
corrected (a check-bit error leaves the data as it is). Any other syndrome is
uncorrectable. A burst is okay when every beat is clean, corrected when some
beats were corrected and none is uncorrectable, and uncorrectable otherwise.
Poisoned writes (check byte XOR ``0x03``, weight two) decode as uncorrectable
on every beat; a further single-bit error in a poisoned beat may make it look
corrected.

Decoding takes two pipeline stages: syndrome, then correction and
classification. Every decoded burst of a host read, fill or scrub read is
classified and logged. A burst answered with time-out is not.

======================  ==============================================================
Log                     Content
======================  ==============================================================
``CE_COUNT``            Bursts with a corrected error, saturating at ``0xFFFFFFFF``
``UE_COUNT``            Uncorrectable bursts, saturating
``CE_FIRST``/``LAST``   Burst address, the lowest corrected beat, its syndrome
``UE_FIRST``/``LAST``   Burst address, the lowest uncorrectable beat, its syndrome
======================  ==============================================================

A FIRST record is kept until ``ECC_CLEAR`` is written; a LAST record is
overwritten by every later error. Causes ``ECC_CE`` and ``ECC_UE`` are raised
per burst. With ``CTRL.SCRUB_ON_CE`` set, a host read with a corrected error
asks the scrubber for a scrub of its address.

Injection flips bits of one beat of the next write burst after encoding:
``ECC_INJ.BEAT`` selects the beat and ``ECC_INJ_DATA`` and
``ECC_INJ_CHECK`` the data and check bits. With ``ECC_INJ.CONTINUOUS`` clear,
``ECC_INJ.ENABLE`` clears itself after one burst; with it set, every write
burst is injected until firmware clears ``ENABLE``. Fill and scrub write-backs
are write bursts too.

Refresh
-------

A tick comes every ``T_REFI`` cycles while ``CTRL.INIT_DONE`` and
``CTRL.REF_EN`` are set. The refresh credit is ticks minus refreshes issued by
the refresh logic: positive values are owed refreshes, negative values are
refreshes pulled in. It lies between -8 and 9.

The DRAM counts its refresh interval from the first refresh it receives, and
the block counts from the same refresh. Once both bits are set, the block
issues a refresh ahead of host traffic, and that refresh brings the first
tick, so the credit stays 0 and the next tick comes ``T_REFI`` cycles after
it. The two counts then tick together, and the DRAM never owes more than the
credit says. It can be further in advance than the credit shows, because a
training window can leave a PHY refresh over (see `PHY windows`_). The
difference is at most one refresh for every training window since the credit
was last at -8 (or since the first refresh), and at most eight. The DRAM
ignores a refresh that finds eight already in advance, so the two agree again
whenever the credit reaches -8.

* While no request is queued and no maintenance job runs, the block refreshes
  until the credit is -8: it pays owed refreshes and pulls in up to eight.
* When the credit reaches ``REF_URGENT`` (reset 4), the block raises a hold,
  stops activates, lets issued bursts finish, precharges all banks and
  refreshes until the credit is below ``REF_URGENT``.
* A tick that finds eight owed is an error: cause ``REFRESH_LATE``, counted in
  ``REF_LATE_COUNT``, and the credit becomes 9 and no higher. A tick that
  finds nine owed is lost to the credit.

A refresh sequence is PREA (when a bank is open or the state is unknown),
``T_RP``, REF, and the hold falls after the REF. ``T_RFC`` then keeps the
next command away. Over any span without REFRESH_LATE, refreshes issued equal
ticks minus the change of the credit, and ``REF_TICKS`` and ``REF_COUNT``
count both. Ticks dropped in a training window are not counted. A refresh
that finds the credit at -8 with no tick leaves it there, as the DRAM does.
This happens only when ``REF_EN`` or ``INIT_DONE`` is cleared while the
first refresh is under way. Refreshes from the firmware queue do not change
the credit. Firmware should issue no
REF between the initialization ZQCL and ``INIT_DONE``, because the DRAM would
start its count from that refresh.

ZQCS runs every ``ZQ_INTERVAL`` cycles (reset 400,000) while
``CTRL.ZQ_EN`` and ``INIT_DONE`` are set, as a sequence of PREA, ``T_RP``
and ZQCS. The interval counter loads ``ZQ_INTERVAL`` when it runs out and
while either bit is clear, so a new value takes effect after the interval
under way, or at once when ``ZQ_EN`` is cleared and set again.

Firmware DRAM command queue
---------------------------

Firmware reaches the DRAM through an eight-entry queue. It writes
``CMDQ_ARG`` and then ``CMDQ_PUSH`` with the operation; a push into a full
queue is refused with PSLVERR and raises ``CMDQ_ERR``. Entries run in order,
between host commands, under a hold. The queue runs whether or not
``INIT_DONE`` is set. ``CMDQ_DONE`` is raised when the last entry has run.

=======  =====  ============================================================
Op       Code   What it does
=======  =====  ============================================================
NOP      0      Nothing
MRS      1      MRS of mode register ``MR`` with ``ARG[13:0]``, then
                ``T_MRD`` to the next MRS and ``T_MOD`` to other commands
ZQCL     2      ZQCL, then ``T_ZQCL``
PREA     3      PREA, then ``T_RP``
REF      4      REF, then ``T_RFC``
WAIT     5      Wait ``ARG`` cycles
RESET_N  6      Drive ``reset_n`` to ``ARG[0]`` from the next cycle
CKE      7      Drive ``cke`` to ``ARG[0]`` from the next cycle
=======  =====  ============================================================

MRS, ZQCL and REF need every bank closed, so the queue issues a PREA first
when a bank is open or the bank state is unknown. No DRAM command is issued
while ``cke`` is low: MRS, ZQCL, PREA and REF entries then retire without a
command. A WAIT lasts at least ``ARG`` cycles, and codes 8 to 15 retire like
NOP. Both levels are 0 after reset, and the initialization is: ``RESET_N 1``,
``WAIT`` 500 µs, ``CKE 1``, ``WAIT`` tXPR, the seven MRS entries, ``ZQCL``,
a ``WAIT`` that covers tZQinit beyond ``T_ZQCL`` and tDLLK, then
``CTRL.INIT_DONE``. With ``INIT_DONE`` set and the
bank state unknown, the block issues a PREA before its first host command.

PHY windows
-----------

The block is the controller side of Catalpa-PTS's PHY-master and update
handshakes.

On a PHY-master request the block raises a hold, lets issued bursts and their
data finish (every write burst out, every read answered), refreshes while the
credit is at ``REF_URGENT`` or above, and issues a PREA when a bank is open
or the bank state is unknown. It raises ``dfi_phymstr_ack_o`` at the earliest
one cycle after the first cycle in which a command on ``ROW_PHASE`` of
``dfi_cmd_o`` would meet ``T_RP``, ``T_RFC``, ``T_WR``, ``T_RTP``, ``T_MOD``,
``T_ZQCS`` and ``T_ZQCL`` since the block's last command on ``dfi_cmd_o``, so
a PHY command on any phase of the acknowledge cycle is legal. It comes later
while another bank timing still runs (tRC, tRRD, tFAW, tCCD, tWTR, tRTW, tRCD
or tMRD) or when one of those seven registers is 1. These cycles are counted at
the ports, where the commands and the acknowledge are seen. For example, at
the reset timings a REF on ``dfi_cmd_o`` in cycle ``c`` is followed by the
acknowledge in cycle ``c + 141`` at the earliest, and a PHY command on phase
0 of that cycle comes 563 DRAM clocks after the REF (tRFC is 560). For a
request of any type other than training the ticks go on through the window,
and the owed refreshes are paid after it.

A training request (type 3) is acknowledged only with the credit between -7
and 0. Catalpa-PTS refreshes at the grant of a training window and then every
``T_REFI`` cycles of its own, and in held modes it postpones up to eight and
pays them before it releases the window. The bounds follow from that:

* With a refresh owed, the block refreshes first. At 0 or below, the PHY can
  postpone eight and the DRAM still owes no more than eight.
* With eight pulled in, the DRAM would ignore the refresh at the grant, so
  the block does not start the window job until the next tick has taken the
  credit to -7. Host traffic runs meanwhile, and the request waits up to
  ``T_REFI`` cycles.

While the acknowledge of a training window is high, the tick counter keeps
running but the ticks are dropped, because the PHY pays each of them with a
refresh of its own. A tick is counted after all when the request falls
within four cycles of it, since the PHY's own tick in that span can come too
late for a refresh before the release. Every dropped tick is then matched by
a PHY refresh, and at most one PHY refresh is left over (see `Refresh`_).
For example, a window held for exactly 25 ticks of the PHY gets 25 PHY
refreshes (the grant and 24 ticks), and the block drops at most 25 of its
ticks. The PHY's ``T_REFI`` must not be longer than the block's.

While an acknowledge is high every phase of ``dfi_cmd_o`` is deselect, no
write data is driven and no read enable is raised. The acknowledge falls in
the cycle after the request falls, the bank table is taken as all closed, and
host traffic resumes. A request that falls before it is acknowledged ends the
hold with nothing acknowledged.

An update request is handled the same way without the refreshes, the PREA and
the timing wait: the block acknowledges once no burst or data is in flight.

One window at a time: a request arriving while the other kind's acknowledge
is high waits until that acknowledge has fallen. When both are pending at the
decision, PHY-master goes first. A window whose acknowledge stays high for
``WIN_LIMIT`` cycles (reset 262,144) raises ``WIN_LIMIT`` once; the block
cannot take the bus back and keeps the acknowledge high. ``WINDOWS`` counts
acknowledged windows of both kinds.

Maintenance priority
--------------------

The maintenance unit runs one job at a time and finishes it before the next.
When several are pending, it starts them in this order: urgent refresh,
PHY-master window, update window, firmware queue, ZQCS, the PREA that ends an
unknown bank state once ``INIT_DONE`` is set, refresh while idle. A request
that is still high from before a reset blocks every job until it falls.

Patrol scrubber
---------------

With ``CTRL.SCRUB_EN`` set, the scrubber offers one burst address every
``SCRUB_INTERVAL`` cycles (reset 4,096), walking from ``SCRUB_START`` to
``SCRUB_END`` and wrapping, and raises ``SCRUB_PASS`` at each wrap. Addresses
asked for by ``SCRUB_ON_CE`` (a two-entry queue; a third is dropped) go
before the walk. While a scrub is offered the host request waits, and the
scrub enters intake once the requests ahead of it have left stage 1, so its
outcome (dropped, retried or entered) is known in the cycle after it is
taken.

In intake stage 2 a scrub is dropped if a write entry already exists for its
address, or if its address is a decode error. If fewer than three write
entries are free it is not entered and the same address is offered again at
the next interval, so a scrub never takes one of the last two. Otherwise it
becomes a scrub entry in the chain of its address.

Registers
---------

APB4, 32 bits, word aligned, one cycle per access (``pready_o`` high in the
access phase). PSLVERR marks an access to an unmapped address, a write to a
read-only register and a push into a full command queue; such a write
changes nothing. Unused bits read as zero. The header
``include/cpt_mcs_regs.h`` gives the same map for firmware.

=========  ====================  ======  =================================================
Offset     Name                  Access  Fields (reset)
=========  ====================  ======  =================================================
0x000      ID                    RO      0x4D435331
0x004      CTRL                  RW      0 INIT_DONE (0), 1 REF_EN (1), 2 ZQ_EN (1),
                                         3 SCRUB_EN (0), 4 SCRUB_ON_CE (0),
                                         5 PAGE_CLOSED (0), 6 MAP_STREAM (0),
                                         7 MAP_HASH (0), 8 ROWS_128K (1)
0x008      STATUS                RO      0 IDLE (below), 1 PHYMSTR_ACK, 2 PHYUPD_ACK,
                                         3 CMDQ_BUSY, 4 RESYNC, 5 DIR_WRITE (picker
                                         in the write direction), 6 HOLD (below),
                                         12:8 read entries, 20:16 write entries,
                                         28:24 refresh credit (two's complement),
                                         0x41 after reset
0x00C      IRQ_STATUS            W1C     one sticky bit per cause (table below)
0x010      IRQ_ENABLE            RW      one enable per cause (0)
0x020      TIM0                  RW      5:0 T_RCD (6), 13:8 T_RP (6), 22:16 T_RAS (13),
                                         30:24 T_RC (19)
0x024      TIM1                  RW      3:0 T_RRD_S (1), 7:4 T_RRD_L (2), 13:8 T_FAW (9),
                                         18:16 T_CCD_S (1), 22:20 T_CCD_L (2),
                                         27:24 T_RTP (4)
0x028      TIM2                  RW      5:0 T_WR (11), 12:8 T_WTR_S (6),
                                         20:16 T_WTR_L (8), 28:24 T_RTW (4)
0x02C      TIM3                  RW      9:0 T_RFC (140), 15:12 T_MRD (2),
                                         21:16 T_MOD (7), 30:24 T_ZQCS (32)
0x030      TIM4                  RW      15:0 T_REFI (3120), 25:16 T_ZQCL (128)
0x034      PHASE                 RW      1:0 ROW_PHASE (1), 5:4 RD_PHASE (2),
                                         9:8 WR_PHASE (0)
0x038      DFI_TIMING            RW      4:0 WR_DELAY (4), 12:8 RDEN_DELAY (14),
                                         21:16 RD_LATENCY (16), 26:24 RD_SLACK (0)
0x03C      RD_TIMEOUT            RW      7:0 RD_TIMEOUT (64)
0x040      POLICY                RW      4:0 WR_HIGH (12), 12:8 WR_LOW (4),
                                         23:16 PAGE_IDLE (64)
0x044      AGE_LIMIT             RW      15:0 AGE_LIMIT (256)
0x048      REF_CTRL              RW      3:0 REF_URGENT (4)
0x04C      ZQ_INTERVAL           RW      23:0 (400,000)
0x050      WIN_LIMIT             RW      23:0 (262,144)
0x054      SCRUB_INTERVAL        RW      23:0 (4,096)
0x058      SCRUB_START           RW      27:0 (0)
0x05C      SCRUB_END             RW      27:0 (0x7FFFFFF)
0x060      ECC_INJ               RW      0 ENABLE (0), 1 CONTINUOUS (0), 6:4 BEAT (0)
0x064      ECC_INJ_DATA          RW      31:0 data bits to flip (0)
0x068      ECC_INJ_CHECK         RW      7:0 check bits to flip (0)
0x06C      ECC_CLEAR             WO      writing any value clears the four ECC records
0x070      CE_COUNT              RO      corrected bursts
0x074      UE_COUNT              RO      uncorrectable bursts
0x080      CE_FIRST_ADDR         RO      27:0 burst address
0x084      CE_FIRST_INFO         RO      31 VALID, 10:8 beat, 7:0 syndrome
0x088      CE_LAST_ADDR          RO      as above
0x08C      CE_LAST_INFO          RO
0x090      UE_FIRST_ADDR         RO
0x094      UE_FIRST_INFO         RO
0x098      UE_LAST_ADDR          RO
0x09C      UE_LAST_INFO          RO
0x0A0      CMDQ_ARG              RW      23:0 argument of the next push (0)
0x0A4      CMDQ_PUSH             WO      3:0 op, 6:4 MR; pushes with CMDQ_ARG
0x0A8      CMDQ_STATUS           RO      3:0 entries queued, 4 BUSY, 5 CKE, 6 RESET_N
0x100      PERF_CLEAR            WO      writing any value clears 0x104 to 0x13C
0x104      READS                 RO      host reads accepted
0x108      WRITES                RO      host writes accepted
0x10C      FORWARDS              RO      reads answered from the write queue
0x110      ROW_HITS              RO      column commands whose row was open at acceptance
0x114      ROW_MISSES            RO      column commands whose bank was closed at acceptance
0x118      ROW_CONFLICTS         RO      column commands whose bank was open on another row
0x11C      REF_COUNT             RO      refreshes issued by the refresh logic
0x120      REF_TICKS             RO      refresh ticks
0x124      WINDOWS               RO      acknowledged PHY windows
0x128      MAX_RD_LATENCY        RO      longest host read, acceptance to response valid
0x12C      DECODE_ERRORS         RO      decode errors
0x130      REF_LATE_COUNT        RO      REFRESH_LATE errors
0x134      RD_TIMEOUTS           RO      read path errors (lost or spurious)
0x138      SCRUBS                RO      scrub entries made
0x13C      POISONED              RO      entries poisoned
=========  ====================  ======  =================================================

``STATUS.IDLE`` is set while intake and both queues are empty, the DFI unit
has no write burst to send and no read tag in flight, the read path is not
resynchronizing and no maintenance job runs. It does not wait for a burst in
the decoder or for responses and acknowledges that the host has not taken.
``STATUS.HOLD`` is set while host, fill and scrub commands are held because a
maintenance job or PHY window runs, a window request from before a reset is
still high, or ``cke`` is low.

The counters from 0x104 saturate at ``0xFFFFFFFF``. Row classes are taken
from the bank table when the entry is made and counted when its column command
issues (a fill read counts as the entry's column command; its write does not
count again).

Interrupts
~~~~~~~~~~

Each cause sets its sticky bit in ``IRQ_STATUS``. Writing 1 clears a bit; a
cause in the same cycle as the clear keeps it set. ``irq_o`` is the OR of
``IRQ_STATUS & IRQ_ENABLE``, registered, so it changes one cycle after the two
registers do. For example, a write to either register in access cycle ``t``
is returned by a read whose setup cycle is ``t+1``, and ``irq_o`` follows in
``t+2``.

===  ================  ==========================================================
Bit  Cause             Raised when
===  ================  ==========================================================
0    DECODE_ERR        A request is a decode error
1    ECC_CE            A decoded burst is corrected
2    ECC_UE            A decoded burst is uncorrectable
3    POISON            An entry is poisoned
4    RD_TIMEOUT        A lost burst is found
5    RD_SPURIOUS       A spurious burst is found
6    REFRESH_LATE      A tick finds eight refreshes owed
7    WIN_LIMIT         A window's acknowledge has been high ``WIN_LIMIT`` cycles
8    CMDQ_DONE         The firmware queue has run its last entry
9    CMDQ_ERR          A push into a full firmware queue
10   SCRUB_PASS        The patrol walk wraps
===  ================  ==========================================================

Where requests meet
-------------------

=======================================================  ==========================================
Meeting                                                  Outcome
=======================================================  ==========================================
Two requests to one address                              Acceptance order (`Queues and ordering`_)
Merge and pick of one write entry in one cycle           No merge, a new entry behind it
Dependency on an entry picked in the same cycle          Cleared in the next cycle
Fill data and merge on one entry in one cycle            Merge bytes win
Forward and decoded burst on the response array          Burst writes, the forward waits a cycle
Forward and host-read pick on the last slots             A forward needs two free slots, a pick one
Scrub and host request at intake                         Scrub first, the host waits a cycle
Read pick in the cycle of a read path error              The read is answered with time-out
PHY-master and update requests together                  PHY-master first
Urgent refresh and a PHY-master request                  Refresh first
Firmware queue entry and host traffic                    The entry runs under a hold between
                                                         host commands
Requests to different addresses                          Order free
Responses to different requests                          Order free
=======================================================  ==========================================

Latency
-------

On an idle block a read to a precharged bank takes accept, intake stage 2,
picker stage 1, the activate, ``T_RCD``, the read command, ``RD_LATENCY``,
realignment, two decoder stages and the response register. The block adds
at most 10 cycles to ``T_RCD`` and ``RD_LATENCY`` for such a miss, and at most
8 to ``RD_LATENCY`` for a row hit.
