Scheduler design
================

The scheduler is nine units around two queues. Intake decides what each
request becomes (a new entry, a merge, a forward or an immediate error) and
writes the queues. The picker reads every entry against the bank table each
cycle and issues one row and one column command. The DFI unit places those
commands on phases, moves write data out and pairs read data with its tags,
the ECC unit encodes and decodes on the way, and the response unit holds read
data in slots until the host takes it. Refresh, ZQ, the firmware queue and the
PHY windows share one maintenance unit that borrows the bus through a hold.

.. code-block:: text

             host req           ┌──────────────┐  entries, age,   ┌──────────────┐ row, col  ┌────────────┐
          ─────────────────────►│ cpt_mcs_     │  deps, state     │ cpt_mcs_pick │──────────►│cpt_mcs_dfi │──► dfi_cmd_o
             write ack ◄────────│ intake       ├─────────────────►│  stage 1, 2  │  issue    │ phases,    │──► dfi_wrdata
                                │ cpt_mcs_queue│◄─────────────────┤              │           │ tags, align│◄── dfi_rddata
                                │ data array   │  issue, cands    └──▲────▲──────┘           └─┬────▲──┬──┘
                                └─┬───▲────▲───┘                     │    │ hold, maint        │    │  │ bursts
                         forward  │   │    │ fill          bank table│    │                    │    │  │
                                  │   │    │ data, poison  ┌─────────┴─┐ ┌┴─────────────┐ wdata │    │  ▼
                                  │   │    └───────────────┤cpt_mcs_ecc│ │ cpt_mcs_ref  │       │ ┌──┴─────────┐
                                  │   └── write data ──────┤ enc, dec  │ │ refresh, ZQ, │       │ │ cpt_mcs_ecc│
                                  ▼                        └─────┬─────┘ │ fw queue,    │       │ └────────────┘
                           ┌─────────────┐   decoded host bursts │       │ windows      │◄── dfi_phymstr/phyupd
             read rsp ◄────┤cpt_mcs_resp ├◄──────────────────────┘       └──────────────┘
                           │ 32 slots    │                         ┌──────────────┐   ┌──────────────┐
                           └─────────────┘                         │ cpt_mcs_bank │   │ cpt_mcs_regs │◄── APB
                                                                   └──────────────┘   └──────────────┘

Every unit has ``clk_i`` and ``rst_ni`` (the synchronized reset), and most take
``cfg_i`` (``cfg_t``) from the registers. The tables below list the other
ports, and ``rtl/mcs/cpt_mcs_top.sv`` connects them. Timing words: *registered* means the output comes straight from a
flop; *same cycle* means it is combinational from the unit's state and inputs
and belongs to the cycle it is seen in.

Intake and queues
-----------------

``cpt_mcs_intake`` holds intake stages 1 and 2 and the write acknowledge
queue. ``cpt_mcs_queue`` holds the 32 entries, the age matrix, the
dependencies and the write data and byte-valid arrays. The two are built
together and talk through their own ports; what leaves them is below.

=========================  ====  ======================  ===========================================================
Port                       Dir   Type                    Meaning
=========================  ====  ======================  ===========================================================
``req_valid_i``            in    1                       Host request channel
``req_ready_o``            out   1
``req_i``                  in    ``host_req_t``
``ack_valid_o``            out   1                       Write acknowledge channel
``ack_ready_i``            in    1
``ack_o``                  out   ``wr_ack_t``
``scrub_valid_i``          in    1                       Scrub offer, taken into stage 1 ahead of the host
``scrub_addr_i``           in    ``addr_t``
``scrub_take_o``           out   1                       Same cycle: the offer is taken
``scrub_retry_o``          out   1                       Stage 2 found fewer than three free write entries
``bank_open_i``            in    16                      Bank table, for the row class at acceptance
``bank_row_i``             in    16 × ``row_t``
``slot_avail_i``           in    ``SlotCntW``            Free response slots (registered)
``slot_fwd_i``             in    ``slot_idx_t``          Slot a forward takes (registered)
``rsp_port_busy_i``        in    1                       A decoded host burst writes the response array next cycle
``fwd_valid_o``            out   1                       Forward or read decode error: writes the slot this cycle
``fwd_slot_o``             out   ``slot_idx_t``
``fwd_id_o``               out   ``id_t``
``fwd_status_o``           out   ``rsp_status_e``
``fwd_data_o``             out   ``data_t``
``fwd_stamp_o``            out   ``stamp_t``             Acceptance stamp
``now_i``                  in    ``stamp_t``             Free-running cycle count
``ent_valid_o``            out   ``ent_vec_t``           Registered entry state toward the picker
``ent_rd_o``               out   ``ent_vec_t``           Next command is a read (host read, or a fill or scrub read)
``ent_wr_o``               out   ``ent_vec_t``           Next command is a write (full, not picked)
``ent_elig_o``             out   ``ent_vec_t``           No unresolved dependency
``ent_urgent_o``           out   ``ent_vec_t``           Aged past AGE_LIMIT or waited on
``ent_kind_o``             out   32 × ``rd_kind_e``
``ent_bank_o``             out   32 × ``bank_t``
``ent_row_o``              out   32 × ``row_t``
``ent_col_o``              out   32 × ``col_t``
``ent_id_o``               out   32 × ``id_t``
``ent_addr_o``             out   32 × ``addr_t``
``ent_stamp_o``            out   32 × ``stamp_t``
``ent_older_o``            out   32 × ``ent_vec_t``      ``[i][j]`` set when entry i is older than entry j
``wq_count_o``             out   5                       Write entries in use
``rq_count_o``             out   5                       Read entries in use
``empty_o``                out   1                       No entry and nothing in intake
``wr_cand_i``              in    ``ent_vec_t``           Picker's write-command candidates this cycle
``col_issue_i``            in    ``col_cmd_t``           Same cycle: the picker's column command
``wdata_req_i``            in    1                       DFI asks for an entry's write data
``wdata_entry_i``          in    ``WrIdxW``
``wdata_valid_o``          out   1                       Registered, the cycle after the request
``wdata_o``                out   ``data_t``
``wdata_poison_o``         out   1
``dec_i``                  in    ``dec_burst_t``         Decoded bursts; fills and scrubs are taken here
``ev_*_o``                 out   1 each                  intake: decode_err, read, write, forward, scrub;
                                                         queue: row_hit, row_miss, row_conflict, poison
=========================  ====  ======================  ===========================================================

A write entry ``w`` is entry ``16 + w``. The write data of an entry is read
once, by the DFI unit, and the entry is freed in that cycle. Dependencies
named by the column command of cycle ``t`` are cleared in cycle ``t+1``.

Picker
------

=========================  ====  ======================  ===========================================================
Port                       Dir   Type                    Meaning
=========================  ====  ======================  ===========================================================
``ent_*_i``                in                            The queue's entry outputs above
``wq_count_i``             in    5
``bank_open_i``            in    16                      Bank unit outputs (registered)
``bank_row_i``             in    16 × ``row_t``
``act_ok_i``               in    16                      ACT to the bank is legal next cycle
``pre_ok_i``               in    16
``rd_ok_i``                in    16
``wr_ok_i``                in    16
``bank_idle_i``            in    16                      Open row unused for PAGE_IDLE cycles
``faw_last_i``             in    1                       One more activate fills the tFAW window
``bank_unknown_i``         in    1                       No host command until a PREA
``hold_i``                 in    1                       Registered: pick no host, fill or scrub command
``maint_cmd_i``            in    ``row_cmd_t``           Registered: issue on the row slot this cycle
``slot_avail_i``           in    ``SlotCntW``
``slot_pick_i``            in    ``slot_idx_t``          Slot a host read takes
``rd_stop_i``              in    1                       Read path resynchronizing: no read command
``inflight_full_i``        in    1                       32 reads in flight
``row_issue_o``            out   ``row_cmd_t``           Same cycle: the row command of this cycle
``col_issue_o``            out   ``col_cmd_t``           Same cycle: the column command of this cycle
``wr_cand_o``              out   ``ent_vec_t``           Registered: entries stage 2 may pick a write for now
``dir_write_o``            out   1                       Current direction
=========================  ====  ======================  ===========================================================

``maint_cmd_i`` is issued unconditionally in the cycle it is valid, and no
other row command is picked in that cycle. The maintenance unit only presents
a command whose timing the bank unit has allowed.

The picker keeps read commands of every kind more than ``RD_SLACK`` cycles
apart, which the DFI unit's pairing relies on (see `DFI`_). A four-bit count
of cycles since the last read and the mask it gives for the next cycle both
load at the edge of the pick, like the masks of the previous cycle. Stage 2
then sees one more flop in its read enable, beside ``rd_stop_i`` and
``inflight_full_i``, and the path from the pick into the DFI command register
is unchanged. At ``RD_SLACK`` 0 the mask never rises.

Bank and timing
---------------

``cpt_mcs_bank`` keeps the open row of each bank and every timer. Its outputs
in cycle ``t`` account for every command issued through ``t-1`` and say
whether a command would be legal in cycle ``t+1``. Stage 2 masks what a pick
of cycle ``t`` forbids in ``t+1``.

All of this is counted in issue cycles. Every command reaches ``dfi_cmd_o``
through the DFI unit's port register one cycle after its issue, so the gap
between two commands is the same at the port, and the timers need no
correction. A user that compares the bank unit's outputs with something seen
at the port must add that cycle itself, as the maintenance unit does for the
PHY-master acknowledge.

=========================  ====  ======================  ===========================================================
Port                       Dir   Type                    Meaning
=========================  ====  ======================  ===========================================================
``row_issue_i``            in    ``row_cmd_t``           The picker's commands of this cycle
``col_issue_i``            in    ``col_cmd_t``
``banks_closed_i``         in    1                       A PHY-master window ended: all banks closed
``bank_open_o``            out   16                      Registered
``bank_row_o``             out   16 × ``row_t``
``bank_unknown_o``         out   1                       Set by reset, cleared by a PREA
``any_open_o``             out   1
``act_ok_o``               out   16
``pre_ok_o``               out   16
``rd_ok_o``                out   16
``wr_ok_o``                out   16
``bank_idle_o``            out   16
``faw_last_o``             out   1
``prea_ok_o``              out   1                       PREA legal next cycle
``ref_ok_o``               out   1                       REF legal next cycle (all closed, tRP, tRFC, tMOD, tZQ)
``mrs_ok_o``               out   1
``zq_ok_o``                out   1
``quiet_o``                out   1                       All closed and tRP, tRFC, tWR, tRTP, tMOD run out
=========================  ====  ======================  ===========================================================

Maintenance
-----------

``cpt_mcs_ref`` runs refresh, ZQ, the firmware queue and the PHY windows as
jobs under a hold. ``cpt_mcs_scrub`` offers scrub addresses to intake.

=========================  ====  ======================  ===========================================================
Port                       Dir   Type                    Meaning
=========================  ====  ======================  ===========================================================
``dfi_phymstr_req_i``      in    1                       Top-level ports
``dfi_phymstr_type_i``     in    2
``dfi_phymstr_ack_o``      out   1
``dfi_phyupd_req_i``       in    1
``dfi_phyupd_ack_o``       out   1
``queue_empty_i``          in    1                       Intake and queues hold nothing
``dfi_idle_i``             in    1                       No write burst pending, no read in flight
``bank_*_i``               in                            ``bank_unknown``, ``any_open``, ``prea_ok``, ``ref_ok``,
                                                         ``mrs_ok``, ``zq_ok``, ``quiet``
``row_issue_i``            in    ``row_cmd_t``           What was issued (for its own sequencing)
``cmdq_push_i``            in    1                       From the registers
``cmdq_cmd_i``             in    ``fw_cmd_t``
``cmdq_full_o``            out   1
``cmdq_count_o``           out   4
``hold_o``                 out   1                       Registered
``maint_cmd_o``            out   ``row_cmd_t``           Registered
``window_o``               out   1                       An acknowledge is high: deselect, no data
``banks_closed_o``         out   1                       PHY-master acknowledge fell
``cke_o``                  out   1
``reset_n_o``              out   1
``ref_credit_o``           out   5                       Two's complement
``busy_o``                 out   1                       A job runs
``ev_*_o``                 out   1 each                  refresh, ref_tick, refresh_late, window, win_limit, cmdq_done
=========================  ====  ======================  ===========================================================

``cpt_mcs_scrub``: ``ce_valid_i``, ``ce_addr_i`` (SCRUB_ON_CE requests),
``scrub_valid_o``, ``scrub_addr_o``, ``scrub_take_i``, ``scrub_retry_i``,
``ev_scrub_pass_o``.

The PHY-master acknowledge goes straight from its flop to the port, while the
commands before it pass the DFI unit's port register, so the acknowledge
must come one cycle later than ``quiet_i`` alone would allow. ``quiet_i`` in
cycle ``t`` says that a command issued in ``t+1`` would be legal, and that
command would be on the port in ``t+2``. We copy ``quiet_i`` into ``quiet_q``
and then into ``quiet_run_q``, each only in a cycle in which nothing issues
(the hold is up and no maintenance command is out), and set the acknowledge
in a cycle in which ``quiet_i`` and ``quiet_run_q`` are both high. Loading only
in such cycles keeps out a ``quiet_i`` taken in the cycle of the PREA itself,
which does not know the PREA yet. Take ``T_RP`` 6 and ``ROW_PHASE`` 3, with
the window's PREA issued in cycle 100 and on the port in 101. ``quiet_i`` rises
in 105, ``quiet_q`` in 106 and ``quiet_run_q`` in 107, and the acknowledge is
high from 108, which is 101 + 6 + 1. A PHY command on phase 0 of cycle 108 is
25 DRAM clocks after the PREA, against a tRP of 22. In cycle 107 it would
have been 21. The decision has the same depth as before. The test for a
cycle in which nothing issues comes from ``fresh_q``, a flop of its own that
copies ``hold_q`` and the absence of a maintenance command. ``hold_q`` starts
a long path through the picker into the bank unit's ``quiet_o``, and with
``fresh`` read from ``hold_q`` directly ``make synth-mcs`` missed setup on
that path.

A covering register of 1 is the one case where the acknowledge comes a cycle
later than the rule asks, because ``quiet_i`` cannot speak for the cycle right
after an issue. No DDR4 speed bin gives 1 for ``T_RP``, ``T_RFC``, ``T_MOD``,
``T_ZQCS`` or ``T_ZQCL``.

The other places where the unit's own counts meet the port need no such
cycle. ``cke`` and ``reset_n`` go through the same port register as the
commands, so a firmware ``WAIT`` between a level and a command, or between
two commands, lasts as long at the port as in the unit. The update
acknowledge waits only for the DFI unit's idle flag, which stays low until
the last write burst has left ``dfi_wrdata_o`` and the last read has been
answered. At the end of a window the acknowledge falls in the cycle after the
request, and ``window_o`` keeps the port deselected one cycle longer, so the
block's first command follows the falling acknowledge by at least a cycle.

DFI
---

=========================  ====  ======================  ===========================================================
Port                       Dir   Type                    Meaning
=========================  ====  ======================  ===========================================================
``row_issue_i``            in    ``row_cmd_t``           Registered here into the command phases
``col_issue_i``            in    ``col_cmd_t``
``window_i``               in    1                       Deselect and no data while high
``cke_i``, ``reset_n_i``   in    1 each
``dfi_*``                  both                          Top-level DFI command and data ports
``wdata_req_o``            out   1                       Ask the queue for an entry's data
``wdata_entry_o``          out   ``WrIdxW``
``enc_valid_i``            in    1                       Encoded burst from the ECC unit
``enc_beats_i``            in    8 × 40
``rd_burst_o``             out   ``rd_burst_t``          Realigned bursts and time-out answers, registered
``rd_stop_o``              out   1                       Registered
``inflight_full_o``        out   1                       Registered
``idle_o``                 out   1
``resync_o``               out   1
``ev_rd_timeout_o``        out   1
``ev_rd_spurious_o``       out   1
=========================  ====  ======================  ===========================================================

The write path is fixed: the DFI unit asks for the data of a write issued in
cycle ``p`` (on the port in ``p+1``) in cycle ``p + WR_DELAY - 2``, the queue
answers registered, the encoder registers, and the DFI unit registers the
burst onto the port in cycle ``p + 1 + WR_DELAY``.

On the read path a burst is paired with the head tag when its first beat
lands in the head's window, and the tag leaves the in-flight queue in that
cycle. That is only safe because the windows of the tags in flight never
overlap. The picker spaces reads so that the window of the tag behind the
head opens after the head's has closed, so a burst in the head's window is
either the head's own or a spurious one. A lost head is then found in the
last cycle of its window, before any burst can land in the next one, and a
late burst of it falls in the discard time. We chose spacing over holding an
answer until the next window is decided. With reads in every cycle each
window overlaps the next, one lost burst shifts every later pairing of the
chain, and a held answer could only leave once the whole chain had resolved,
so no bound on the hold exists.

The answer of a paired tag is held until the tag's own window has closed.
It waits in the output register ``burst_q`` with valid low, while
``window_left_q`` counts the cycles of the window still to come. The answer
leaves in the cycle after ``due + RD_SLACK``, or in the cycle after the
burst's tail completes if that is later. To keep the hold off the pairing
path, the release is decided from ``window_left_q`` and the held flag alone.
Only a burst paired in the last cycle of its window leaves at once, through
the same compare that finds the window.

Two first beats in one window show that one of the bursts is spurious, and
nothing on DFI tells which. A start while ``window_left_q`` is not zero
therefore sends the held answer at once with the time-out status. The start
counts as a spurious burst, so ``RD_SPURIOUS`` is raised and the path
resynchronizes as after any other. The head compare would find it spurious
too, because the next tag is not yet due, but the error does not depend on
that. The time-out answer leaves a cycle ahead of the first drain answer,
which keeps the answers in tag order. No other error can come while an
answer is held, because the next tag's window has not opened
(``HeldNoResync``).

For example, with ``RD_SLACK`` 3 a read due in cycle 466 has the window 466
to 469. A burst starting on phase 0 of cycle 466 is paired and held. If no
other burst starts by cycle 469, ``rd_burst_o`` carries the read's answer
with that burst's data in cycle 470. If another burst starts in cycle 468,
the answer is a time-out in cycle 469 and reads stop. A lone burst starting
on phase 2 of cycle 469 completes in cycle 470 and is answered in cycle 471.
The hold cannot catch a lost burst whose place is taken by a spurious one
inside the window, because only one burst arrives.

At ``RD_SLACK`` 0 the window is the due cycle alone, so nothing is held. An
answer leaves one cycle after a burst that starts on phase 0 and two cycles
after one that starts on a later phase.

``WindowsApart``, ``PairOwnWindow`` and ``LostBeforeNextWindow`` state the
spacing rule in the unit, and ``DataAfterWindow``, ``ExtraStartTimeout`` and
``NoHoldAtSlack0`` state the hold. All are checked in every simulation.
``formal/mcs_pick`` proves the picker's spacing, and the ``window`` task of
``formal/mcs_dfi`` checks the hold to a bounded depth
(``doc/mcs/verification.rst``).

ECC
---

=========================  ====  ======================  ===========================================================
Port                       Dir   Type                    Meaning
=========================  ====  ======================  ===========================================================
``wdata_valid_i``          in    1                       From the queue
``wdata_i``                in    ``data_t``
``wdata_poison_i``         in    1
``enc_valid_o``            out   1                       Registered
``enc_beats_o``            out   8 × 40
``inj_done_o``             out   1                       A one-shot injection was applied
``rd_burst_i``             in    ``rd_burst_t``
``dec_o``                  out   ``dec_burst_t``         Registered, two stages after ``rd_burst_i``
``rsp_port_busy_o``        out   1                       A host burst is in stage 1, so ``dec_o`` writes a slot next cycle
``ce_valid_o``             out   1                       SCRUB_ON_CE request
``ce_addr_o``              out   ``addr_t``
``ecc_clear_i``            in    1
``ecc_status_o``           out   ``ecc_status_t``        Counts and the four log records
``ev_ce_o``, ``ev_ue_o``   out   1 each
=========================  ====  ======================  ===========================================================

Response
--------

=========================  ====  ======================  ===========================================================
Port                       Dir   Type                    Meaning
=========================  ====  ======================  ===========================================================
``col_issue_i``            in    ``col_cmd_t``           A host read's pick reserves its slot
``fwd_*_i``                in                            From intake
``dec_i``                  in    ``dec_burst_t``         Host bursts write their slot
``slot_avail_o``           out   ``SlotCntW``            Registered
``slot_pick_o``            out   ``slot_idx_t``          Lowest free slot
``slot_fwd_o``             out   ``slot_idx_t``          Second lowest free slot
``rsp_valid_o`` etc.       out                           Read response channel
``now_o``                  out   ``stamp_t``             Free-running cycle count
``perf_clear_i``           in    1
``max_latency_o``          out   32
=========================  ====  ======================  ===========================================================

Intake decides a forward on ``slot_fwd_o`` of cycle ``t`` and writes the slot
in ``t+1``, so the response unit holds that slot out of both offers and out of
``slot_avail_o`` in ``t+1``. One slot is therefore out of use in any cycle.
The array sits behind ``cpt_mcs_rf_1r1w``, a one-read one-write register file
wrapper with a behavioral model for simulation.

Registers
---------

``cpt_mcs_regs`` is the APB slave. It drives ``cfg_o`` and ``irq_o``, takes
``status_i`` (``status_t``), ``events_i`` (``events_t``) and ``ecc_status_i``
(``ecc_status_t``), and pushes firmware queue
entries (``cmdq_push_o``, ``cmdq_cmd_o``, ``cmdq_full_i``). It drives
``ecc_clear_o`` and ``perf_clear_o`` and clears ``ECC_INJ.ENABLE`` on
``inj_done_i``.
