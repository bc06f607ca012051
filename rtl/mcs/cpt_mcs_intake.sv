// Scheduler intake
//
// A request is accepted into stage 1, where its address is mapped, checked
// against the capacity and compared with every entry's address. Stage 2 takes
// the youngest matching entry through the age matrix and decides a forward, a
// merge or a new entry, one request per cycle in acceptance order. The match
// vector follows every allocation while a request waits, so no address compare
// sits in front of the stage 2 decision, and a hold register behind stage 2
// lets req_ready_o come from a flop.

module cpt_mcs_intake
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Host requests and write acknowledges
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  host_req_t req_i,
    output logic      ack_valid_o,
    input  logic      ack_ready_i,
    output wr_ack_t   ack_o,

    // Scrub offers
    input  logic  scrub_valid_i,
    input  addr_t scrub_addr_i,
    output logic  scrub_take_o,
    output logic  scrub_retry_o,

    // Bank table, for the row class at acceptance
    input logic [NumBanks-1:0] bank_open_i,
    input row_t [NumBanks-1:0] bank_row_i,

    // Response slots and forwards
    input  logic        [SlotCntW-1:0] slot_avail_i,
    input  slot_idx_t                  slot_fwd_i,
    input  logic                       rsp_port_busy_i,
    output logic                       fwd_valid_o,
    output slot_idx_t                  fwd_slot_o,
    output id_t                        fwd_id_o,
    output rsp_status_e                fwd_status_o,
    output data_t                      fwd_data_o,
    output stamp_t                     fwd_stamp_o,
    input  stamp_t                     now_i,

    // Picker's write candidates of this cycle
    input ent_vec_t wr_cand_i,

    // Entry state from the queue, registered there
    input ent_vec_t                  ent_valid_i,
    input addr_t    [NumEntries-1:0] ent_addr_i,
    input ent_vec_t [NumEntries-1:0] ent_older_i,
    input logic     [ WrEntries-1:0] wr_full_i,
    input logic     [ WrEntries-1:0] wr_picked_i,
    input logic     [ WrEntries-1:0] wr_poison_i,

    // Entry writes toward the queue, at the end of stage 2
    output logic                    alloc_o,
    output logic                    merge_o,
    output ent_idx_t                entry_o,
    output mask_t                   mask_o,
    output data_t                   data_o,
    output addr_t                   addr_o,
    output dram_addr_t              dram_o,
    output id_t                     id_o,
    output stamp_t                  stamp_o,
    output logic                    scrub_o,
    output row_class_e              class_o,
    output logic                    dep_valid_o,
    output ent_idx_t                dep_o,
    output logic       [WrIdxW-1:0] fwd_entry_o,
    input  data_t                   fwd_data_i,
    output logic                    busy_o,

    // Events
    output logic ev_decode_err_o,
    output logic ev_read_o,
    output logic ev_write_o,
    output logic ev_forward_o,
    output logic ev_scrub_o
);

  `include "cpt_mcs_assert.svh"

  localparam int unsigned AckDepth = 4;
  localparam int unsigned AckPtrW = 2;
  localparam int unsigned AckCntW = 3;
  localparam int unsigned RdIdxW = EntIdxW - 1;
  localparam int unsigned BgW = 2;
  localparam int unsigned BaW = 2;

  typedef logic [RdEntries-1:0] rd_vec_t;
  typedef logic [WrEntries-1:0] wr_vec_t;

  // One request in stage 1 or 2
  typedef struct packed {
    logic       valid;
    logic       scrub;
    logic       write;
    logic       decode_err;
    id_t        id;
    addr_t      addr;
    dram_addr_t dram;
    data_t      data;
    mask_t      mask;
    stamp_t     stamp;
    ent_vec_t   match;
  } stage_t;

  typedef enum logic [3:0] {
    OutStall,
    OutForward,
    OutRead,
    OutMerge,
    OutWrite,
    OutScrub,
    OutDrop,
    OutRetry,
    OutReadErr,
    OutWriteErr
  } outcome_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic dram_addr_t map_addr(addr_t addr, logic stream, logic hash);
    dram_addr_t dram;
    logic [BgW-1:0] bg;
    logic [BaW-1:0] ba;
    dram.row = addr[AddrW-1-:RowW];
    if (stream) begin
      bg       = addr[1:0];
      ba       = addr[10:9];
      dram.col = addr[8:2];
    end else begin
      bg       = addr[10:9];
      ba       = addr[8:7];
      dram.col = addr[6:0];
    end
    if (hash) begin
      bg = bg ^ dram.row[1:0];
      ba = ba ^ dram.row[3:2];
    end
    dram.bank = {bg, ba};
    return dram;
  endfunction

  // Lowest set bit as an index, and whether there is one
  function automatic logic [RdIdxW-1:0] lowest_rd(rd_vec_t vec);
    logic [RdIdxW-1:0] idx;
    idx = '0;
    for (int i = RdEntries - 1; i >= 0; i--) begin
      if (vec[i]) idx = RdIdxW'(i);
    end
    return idx;
  endfunction

  function automatic logic [WrIdxW-1:0] lowest_wr(wr_vec_t vec);
    logic [WrIdxW-1:0] idx;
    idx = '0;
    for (int i = WrEntries - 1; i >= 0; i--) begin
      if (vec[i]) idx = WrIdxW'(i);
    end
    return idx;
  endfunction

  // Index of a one-hot vector as an OR of the set positions
  function automatic ent_idx_t onehot_idx(ent_vec_t vec);
    ent_idx_t idx;
    idx = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (vec[e]) idx = idx | ent_idx_t'(e);
    end
    return idx;
  endfunction

  function automatic wr_vec_t clear_lowest(wr_vec_t vec);
    return vec & (vec - wr_vec_t'(1));
  endfunction

  // Match bits of the entry allocated at this edge are replaced by the
  // compare with the allocating request
  function automatic ent_vec_t follow(ent_vec_t match, ent_vec_t alloc_vec, logic same);
    return (match & ~alloc_vec) | (alloc_vec & {NumEntries{same}});
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers and acknowledge queue state
  // ---------------------------------------------------------------------------

  stage_t s2_q;
  stage_t hold_q;

  wr_ack_t [AckDepth-1:0] ack_fifo_q;
  logic    [ AckPtrW-1:0] ack_wr_ptr_q;
  logic    [ AckPtrW-1:0] ack_rd_ptr_q;
  logic    [ AckCntW-1:0] ack_count_q;

  // ---------------------------------------------------------------------------
  // Stage 1: accept, map and compare
  // ---------------------------------------------------------------------------

  logic   req_fire;
  logic   in_valid;
  stage_t in_stage;
  addr_t  in_addr;

  // A scrub is taken only into an empty intake, so its stage 2 is the next
  // cycle and the scrubber gets any retry there. The host waits meanwhile.
  assign scrub_take_o = scrub_valid_i && !s2_q.valid && !hold_q.valid;
  assign req_ready_o  = cfg_i.init_done && !hold_q.valid && !scrub_valid_i;
  assign req_fire     = req_valid_i && req_ready_o;
  assign in_valid     = req_fire || scrub_take_o;
  assign in_addr      = scrub_take_o ? scrub_addr_i : req_i.addr;

  always_comb begin
    in_stage            = '0;
    in_stage.valid      = in_valid;
    in_stage.scrub      = scrub_take_o;
    in_stage.write      = !scrub_take_o && req_i.write;
    in_stage.decode_err = !cfg_i.rows_128k && in_addr[AddrW-1];
    in_stage.id         = req_i.id;
    in_stage.addr       = in_addr;
    in_stage.dram       = map_addr(in_addr, cfg_i.map_stream, cfg_i.map_hash);
    in_stage.data       = req_i.data;
    in_stage.mask       = scrub_take_o ? '0 : req_i.mask;
    in_stage.stamp      = now_i;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      in_stage.match[e] = ent_addr_i[e] == in_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: youngest matching entry
  // ---------------------------------------------------------------------------

  ent_vec_t live_match;
  ent_vec_t youngest;
  wr_vec_t  young_wr;
  logic     young_any;
  logic     young_write;
  logic     young_full;
  logic     young_picked;
  logic     young_poison;
  logic     young_cand;
  logic     write_match;
  ent_idx_t young_idx;

  assign live_match = s2_q.match & ent_valid_i;

  // ent_older_i[e][j] is set when e is older than j
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      youngest[e] = live_match[e] && !(|(live_match & ent_older_i[e]));
    end
  end

  assign young_wr     = youngest[NumEntries-1:RdEntries];
  assign young_any    = |youngest;
  assign young_write  = |young_wr;
  assign young_full   = |(young_wr & wr_full_i);
  assign young_picked = |(young_wr & wr_picked_i);
  assign young_poison = |(young_wr & wr_poison_i);
  assign young_cand   = |(youngest & wr_cand_i);
  assign write_match  = |live_match[NumEntries-1:RdEntries];
  assign young_idx    = onehot_idx(youngest);

  // ---------------------------------------------------------------------------
  // Stage 2: outcome
  // ---------------------------------------------------------------------------

  rd_vec_t               rd_free;
  wr_vec_t               wr_free;
  logic                  rd_any_free;
  logic                  wr_any_free;
  logic                  wr_three_free;
  logic     [RdIdxW-1:0] rd_free_idx;
  logic     [WrIdxW-1:0] wr_free_idx;
  logic                  slot_ok;
  logic                  ack_ok;
  outcome_e              outcome;
  logic                  s2_done;

  assign rd_free       = ~ent_valid_i[RdEntries-1:0];
  assign wr_free       = ~ent_valid_i[NumEntries-1:RdEntries];
  assign rd_any_free   = |rd_free;
  assign wr_any_free   = |wr_free;
  assign wr_three_free = |clear_lowest(clear_lowest(wr_free));
  assign rd_free_idx   = lowest_rd(rd_free);
  assign wr_free_idx   = lowest_wr(wr_free);

  // A forward writes its slot in the next cycle, so it needs the port free
  // then and a second free slot in case the picker takes one now
  assign slot_ok       = slot_avail_i >= SlotCntW'(2) && !rsp_port_busy_i;
  assign ack_ok        = ack_count_q != AckCntW'(AckDepth);

  always_comb begin
    outcome = OutStall;
    if (!s2_q.valid) begin
      outcome = OutStall;
    end else if (s2_q.scrub) begin
      if (s2_q.decode_err || write_match) begin
        outcome = OutDrop;
      end else if (!wr_three_free) begin
        outcome = OutRetry;
      end else begin
        outcome = OutScrub;
      end
    end else if (!s2_q.write) begin
      if (s2_q.decode_err) begin
        outcome = slot_ok ? OutReadErr : OutStall;
      end else if (young_write && young_full) begin
        outcome = slot_ok ? OutForward : OutStall;
      end else begin
        outcome = rd_any_free ? OutRead : OutStall;
      end
    end else if (!ack_ok) begin
      outcome = OutStall;
    end else if (s2_q.decode_err) begin
      outcome = OutWriteErr;
    end else if (young_write && !young_picked && !young_cand) begin
      outcome = OutMerge;
    end else begin
      outcome = wr_any_free ? OutWrite : OutStall;
    end
  end

  assign s2_done = outcome != OutStall;

  // ---------------------------------------------------------------------------
  // Entry writes
  // ---------------------------------------------------------------------------

  logic     new_read;
  logic     new_write;
  ent_idx_t new_entry;
  ent_vec_t alloc_vec;
  logic     open;
  row_t     open_row;

  assign new_read  = outcome == OutRead;
  assign new_write = outcome == OutWrite || outcome == OutScrub;
  assign new_entry = new_read ? {1'b0, rd_free_idx} : {1'b1, wr_free_idx};
  assign alloc_vec = (new_read || new_write) ? ent_vec_t'(1) << new_entry : '0;
  assign open      = bank_open_i[s2_q.dram.bank];
  assign open_row  = bank_row_i[s2_q.dram.bank];

  assign alloc_o   = new_read || new_write;
  assign merge_o   = outcome == OutMerge;
  assign entry_o   = merge_o ? young_idx : new_entry;
  assign mask_o    = s2_q.mask;
  assign data_o    = s2_q.data;
  assign addr_o    = s2_q.addr;
  assign dram_o    = s2_q.dram;
  assign id_o      = s2_q.id;
  assign stamp_o   = s2_q.stamp;
  assign scrub_o   = s2_q.scrub;

  always_comb begin
    if (!open) begin
      class_o = RowMiss;
    end else if (open_row == s2_q.dram.row) begin
      class_o = RowHit;
    end else begin
      class_o = RowConflict;
    end
  end

  // The youngest entry of the address is waited on unless its write command
  // issued in an earlier cycle, since that issue has already released its
  // dependants. A read entry is freed at its pick, so a valid one has not
  // issued.
  assign dep_valid_o = young_any && !(young_write && young_picked);
  assign dep_o       = young_idx;

  // ---------------------------------------------------------------------------
  // Stage movement
  // ---------------------------------------------------------------------------

  logic   s2_free;
  logic   same_hold;
  logic   same_in;
  stage_t hold_follow;
  stage_t in_follow;
  stage_t s2_d;
  stage_t hold_d;

  assign s2_free   = !s2_q.valid || s2_done;
  assign same_hold = s2_q.addr == hold_q.addr;
  assign same_in   = s2_q.addr == in_addr;

  always_comb begin
    hold_follow       = hold_q;
    hold_follow.match = follow(hold_q.match, alloc_vec, same_hold);
    in_follow         = in_stage;
    in_follow.match   = follow(in_stage.match, alloc_vec, same_in);
  end

  always_comb begin
    s2_d   = s2_q;
    hold_d = hold_q;
    if (s2_free) begin
      if (hold_q.valid) begin
        s2_d   = hold_follow;
        hold_d = in_follow;
      end else begin
        s2_d   = in_follow;
        hold_d = '0;
      end
    end else if (in_valid) begin
      hold_d = in_follow;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q   <= '0;
      hold_q <= '0;
    end else begin
      s2_q   <= s2_d;
      hold_q <= hold_d;
    end
  end

  assign busy_o = s2_q.valid || hold_q.valid;

  // ---------------------------------------------------------------------------
  // Forwards and read decode errors: the slot is written in the next cycle
  // ---------------------------------------------------------------------------

  logic                     fwd_valid_q;
  slot_idx_t                fwd_slot_q;
  id_t                      fwd_id_q;
  rsp_status_e              fwd_status_q;
  stamp_t                   fwd_stamp_q;
  logic        [WrIdxW-1:0] fwd_entry_q;
  logic                     fwd_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q  <= 1'b0;
      fwd_slot_q   <= '0;
      fwd_id_q     <= '0;
      fwd_status_q <= RspOkay;
      fwd_stamp_q  <= '0;
      fwd_entry_q  <= '0;
      fwd_zero_q   <= 1'b0;
    end else begin
      fwd_valid_q <= outcome == OutForward || outcome == OutReadErr;
      if (outcome == OutForward || outcome == OutReadErr) begin
        fwd_slot_q  <= slot_fwd_i;
        fwd_id_q    <= s2_q.id;
        fwd_stamp_q <= s2_q.stamp;
        fwd_entry_q <= young_idx[WrIdxW-1:0];
        fwd_zero_q  <= outcome == OutReadErr;
        if (outcome == OutReadErr) begin
          fwd_status_q <= RspDecodeErr;
        end else if (young_poison) begin
          fwd_status_q <= RspUncorr;
        end else begin
          fwd_status_q <= RspOkay;
        end
      end
    end
  end

  assign fwd_valid_o  = fwd_valid_q;
  assign fwd_slot_o   = fwd_slot_q;
  assign fwd_id_o     = fwd_id_q;
  assign fwd_status_o = fwd_status_q;
  assign fwd_stamp_o  = fwd_stamp_q;
  assign fwd_entry_o  = fwd_entry_q;
  assign fwd_data_o   = fwd_zero_q ? '0 : fwd_data_i;

  // ---------------------------------------------------------------------------
  // Write acknowledge queue
  // ---------------------------------------------------------------------------

  logic    ack_push;
  logic    ack_pop;
  wr_ack_t ack_new;

  assign ack_push       = outcome inside {OutMerge, OutWrite, OutWriteErr};
  assign ack_pop        = ack_valid_o && ack_ready_i;
  assign ack_new.id     = s2_q.id;
  assign ack_new.status = outcome == OutWriteErr ? AckDecodeErr : AckOkay;

  always_ff @(posedge clk_i) begin
    if (ack_push) begin
      ack_fifo_q[ack_wr_ptr_q] <= ack_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_wr_ptr_q <= '0;
      ack_rd_ptr_q <= '0;
      ack_count_q  <= '0;
    end else begin
      if (ack_push) begin
        ack_wr_ptr_q <= ack_wr_ptr_q + AckPtrW'(1);
      end
      if (ack_pop) begin
        ack_rd_ptr_q <= ack_rd_ptr_q + AckPtrW'(1);
      end
      ack_count_q <= ack_count_q + AckCntW'(ack_push) - AckCntW'(ack_pop);
    end
  end

  assign ack_valid_o     = ack_count_q != '0;
  assign ack_o           = ack_fifo_q[ack_rd_ptr_q];

  // ---------------------------------------------------------------------------
  // Scrub answer and events
  // ---------------------------------------------------------------------------

  assign scrub_retry_o   = outcome == OutRetry;
  assign ev_read_o       = req_fire && !req_i.write;
  assign ev_write_o      = req_fire && req_i.write;
  assign ev_decode_err_o = outcome == OutReadErr || outcome == OutWriteErr;
  assign ev_forward_o    = outcome == OutForward;
  assign ev_scrub_o      = outcome == OutScrub;

  // Intake reads only the map, capacity and INIT_DONE bits of the configuration
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reference compare for MatchIsCurrent
  ent_vec_t match_now;
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      match_now[e] = ent_addr_i[e] == s2_q.addr;
    end
  end

  // Host channels
  `CPT_MCS_ASSUME(ReqHeld, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  `CPT_MCS_ASSERT(AckHeld, ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(ack_o))
  `CPT_MCS_ASSERT(NoReadyBeforeInit, !cfg_i.init_done |-> !req_ready_o)
  `CPT_MCS_ASSERT_KNOWN(ReqReadyKnown, req_ready_o)
  `CPT_MCS_ASSERT_KNOWN(AckValidKnown, ack_valid_o)
  `CPT_MCS_ASSERT_KNOWN(AckPayloadKnown, ack_valid_o ? ack_o : '0)

  // Stages and acknowledge queue
  `CPT_MCS_ASSERT(HoldBehindStage2, hold_q.valid |-> s2_q.valid)
  `CPT_MCS_ASSERT(ScrubDecidesAtOnce, s2_q.valid && s2_q.scrub |-> s2_done)
  `CPT_MCS_ASSERT(AckNoOverflow, ack_push |-> ack_count_q != AckCntW'(AckDepth))
  `CPT_MCS_ASSERT(AckCountBounded, ack_count_q <= AckCntW'(AckDepth))

  // Stage 2 decisions
  `CPT_MCS_ASSERT(YoungestOneHot, $onehot0(youngest))
  `CPT_MCS_ASSERT(YoungestMatches, youngest != '0 |-> ent_addr_i[young_idx] == s2_q.addr)
  `CPT_MCS_ASSERT(MatchIsCurrent, s2_q.valid |-> (live_match == (ent_valid_i & match_now)))
  `CPT_MCS_ASSERT(ForwardHasSlots,
                  outcome inside {OutForward, OutReadErr} |-> slot_avail_i >= SlotCntW'(2))
  `CPT_MCS_ASSERT(ForwardFromFull, outcome == OutForward |-> young_write && young_full)
  `CPT_MCS_ASSERT(MergeNotCandidate,
                  merge_o |-> !wr_cand_i[entry_o] && !wr_picked_i[entry_o[WrIdxW-1:0]])
  `CPT_MCS_ASSERT(AllocFree, alloc_o |-> !ent_valid_i[entry_o])
  `CPT_MCS_ASSERT(ScrubKeepsTwo, outcome == OutScrub |-> wr_three_free)

  `CPT_MCS_COVER(CoverForward, outcome == OutForward)
  `CPT_MCS_COVER(CoverForwardPoison, outcome == OutForward && young_poison)
  `CPT_MCS_COVER(CoverMerge, outcome == OutMerge)
  `CPT_MCS_COVER(
      CoverMergeBlocked,
      s2_q.valid && s2_q.write && young_write && !young_picked && young_cand && outcome == OutWrite)
  `CPT_MCS_COVER(CoverDepOnPicked, outcome == OutWrite && young_write && young_picked)
  `CPT_MCS_COVER(CoverHold, hold_q.valid)
  `CPT_MCS_COVER(CoverAckFull, ack_count_q == AckCntW'(AckDepth))
  `CPT_MCS_COVER(CoverScrubRetry, outcome == OutRetry)
  `CPT_MCS_COVER(CoverScrubEntry, outcome == OutScrub)

  // A new entry waits on the youngest entry of its address that has not
  // issued, and on nothing when every such entry has
  ent_vec_t unissued_match;
  ent_vec_t dep_ahead;

  always_comb begin
    unissued_match = live_match & ~{wr_picked_i, {RdEntries{1'b0}}};
    for (int unsigned e = 0; e < NumEntries; e++) begin
      dep_ahead[e] = !unissued_match[e] || ent_idx_t'(e) == dep_o || ent_older_i[e][dep_o];
    end
  end

  `CPT_MCS_ASSERT(DepOnYoungestUnissued,
                  alloc_o |-> dep_valid_o == (unissued_match != '0)
                  && (!dep_valid_o || (unissued_match[dep_o] && &dep_ahead)))

  // A merge goes into the youngest entry of its address
  ent_vec_t merge_ahead;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      merge_ahead[e] = !live_match[e] || ent_idx_t'(e) == entry_o || ent_older_i[e][entry_o];
    end
  end

  `CPT_MCS_ASSERT(MergeIntoYoungest, merge_o |-> live_match[entry_o] && &merge_ahead)
`endif

endmodule
