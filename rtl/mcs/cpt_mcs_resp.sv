// Response unit of the scheduler
//
// A host read holds one of 32 slots from its pick, or a forward from the
// cycle intake writes it, until the host takes its response. Completed slots
// wait in completion order and are read out of the slot data array onto the
// read response channel. A completion that finds the channel free and nothing
// waiting goes straight to the output register, so the idle latency is one
// cycle from the decoder.

module cpt_mcs_resp
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Host read picks reserve their slot
    input col_cmd_t col_issue_i,

    // Forwards and read decode errors from intake
    input logic        fwd_valid_i,
    input slot_idx_t   fwd_slot_i,
    input id_t         fwd_id_i,
    input rsp_status_e fwd_status_i,
    input data_t       fwd_data_i,
    input stamp_t      fwd_stamp_i,

    // Decoded bursts
    input dec_burst_t dec_i,

    // Slot credits
    output logic      [SlotCntW-1:0] slot_avail_o,
    output slot_idx_t                slot_pick_o,
    output slot_idx_t                slot_fwd_o,

    // Read response channel
    output logic    rsp_valid_o,
    input  logic    rsp_ready_i,
    output rd_rsp_t rsp_o,

    output stamp_t              now_o,
    input  logic                perf_clear_i,
    output logic   [CountW-1:0] max_latency_o
);

  `include "cpt_mcs_assert.svh"

  typedef logic [NumSlots-1:0] slot_vec_t;

  // Lowest set bit, slot 0 when none is set
  function automatic slot_idx_t lowest(slot_vec_t vec);
    slot_idx_t idx;
    idx = '0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = slot_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic slot_vec_t clear_lowest(slot_vec_t vec);
    return vec & (vec - slot_vec_t'(1));
  endfunction

  function automatic rsp_status_e dec_status(logic timeout, ecc_class_e class_);
    if (timeout) begin
      return RspTimeout;
    end
    unique case (class_)
      EccOkay: return RspOkay;
      EccCorr: return RspCorrected;
      default: return RspUncorr;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Events of this cycle
  // ---------------------------------------------------------------------------

  logic        pick;
  logic        dec_host;
  logic        complete;
  slot_idx_t   comp_slot;
  data_t       comp_data;
  rsp_status_e comp_status;
  id_t         comp_id;
  stamp_t      comp_stamp;
  logic        release_slot;

  slot_vec_t   free_q;
  id_t         slot_id_q    [NumSlots];
  stamp_t      slot_stamp_q [NumSlots];
  rsp_status_e slot_status_q[NumSlots];

  logic        out_valid_q;
  slot_idx_t   out_slot_q;

  assign pick     = col_issue_i.valid && !col_issue_i.write && col_issue_i.kind == RdHost;
  assign dec_host = dec_i.valid && dec_i.tag.kind == RdHost;
  assign complete = fwd_valid_i || dec_host;

  always_comb begin
    if (fwd_valid_i) begin
      comp_slot   = fwd_slot_i;
      comp_data   = fwd_data_i;
      comp_status = fwd_status_i;
      comp_id     = fwd_id_i;
      comp_stamp  = fwd_stamp_i;
    end else begin
      comp_slot   = dec_i.tag.slot;
      comp_data   = dec_i.timeout ? '0 : dec_i.data;
      comp_status = dec_status(dec_i.timeout, dec_i.class_);
      comp_id     = slot_id_q[dec_i.tag.slot];
      comp_stamp  = slot_stamp_q[dec_i.tag.slot];
    end
  end

  assign release_slot = out_valid_q && rsp_ready_i;

  // ---------------------------------------------------------------------------
  // Free slots
  // ---------------------------------------------------------------------------

  // The pick's slot is always the registered lowest free slot, so we rank the
  // free slots with and without it ahead of the picker's late decision and
  // choose at the end.
  //
  // Intake decides a forward on the slot offered in cycle t and writes it in
  // t+1, so that slot is held out of both offers of t+1 and out of the count
  // that the picker and intake see then.
  slot_vec_t                fwd_vec;
  slot_vec_t                offer_vec;
  slot_vec_t                rank_free;
  slot_idx_t                held_q;
  logic                     held_valid_q;
  logic                     held_free;
  slot_vec_t                release_vec;
  slot_vec_t                pick_vec;
  slot_vec_t                early_free;
  slot_vec_t                free_d;
  slot_idx_t                keep_first;
  slot_idx_t                keep_second;
  slot_idx_t                take_first;
  slot_idx_t                take_second;
  slot_idx_t                slot_pick_q;
  slot_idx_t                slot_fwd_q;
  logic      [SlotCntW-1:0] slot_avail_q;
  logic      [SlotCntW-1:0] slot_avail_d;

  assign fwd_vec = fwd_valid_i ? slot_vec_t'(1) << fwd_slot_i : '0;
  // A slot taken by the host is free from the cycle after next, so the
  // host's ready input meets a register before the slot ranking
  logic      freed_q;
  slot_idx_t freed_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q      <= 1'b0;
      freed_slot_q <= '0;
    end else begin
      freed_q      <= release_slot;
      freed_slot_q <= out_slot_q;
    end
  end

  assign release_vec = freed_q ? slot_vec_t'(1) << freed_slot_q : '0;
  assign pick_vec = slot_vec_t'(1) << slot_pick_q;
  assign offer_vec = slot_vec_t'(1) << slot_fwd_q;
  assign early_free = (free_q & ~fwd_vec) | release_vec;
  assign rank_free = early_free & ~offer_vec;

  assign keep_first = lowest(rank_free);
  assign keep_second = lowest(clear_lowest(rank_free));
  assign take_first = lowest(rank_free & ~pick_vec);
  assign take_second = lowest(clear_lowest(rank_free & ~pick_vec));

  assign free_d = early_free & ~(pick ? pick_vec : '0);
  assign slot_avail_d = slot_avail_q - SlotCntW'(pick) - SlotCntW'(fwd_valid_i)
                        + SlotCntW'(freed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      slot_pick_q  <= slot_idx_t'(0);
      slot_fwd_q   <= slot_idx_t'(1);
      held_q       <= slot_idx_t'(0);
      held_valid_q <= 1'b0;
      slot_avail_q <= SlotCntW'(NumSlots);
    end else begin
      free_q       <= free_d;
      slot_avail_q <= slot_avail_d;
      slot_pick_q  <= pick ? take_first : keep_first;
      slot_fwd_q   <= pick ? take_second : keep_second;
      held_q       <= slot_fwd_q;
      held_valid_q <= 1'b1;
    end
  end

  assign held_free    = held_valid_q && free_q[held_q];
  assign slot_avail_o = slot_avail_q - SlotCntW'(held_free);
  assign slot_pick_o  = slot_pick_q;
  assign slot_fwd_o   = slot_fwd_q;

  // ---------------------------------------------------------------------------
  // Slot fields
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (pick) begin
      slot_id_q[col_issue_i.slot]    <= col_issue_i.id;
      slot_stamp_q[col_issue_i.slot] <= col_issue_i.stamp;
    end
    if (fwd_valid_i) begin
      slot_id_q[fwd_slot_i]    <= fwd_id_i;
      slot_stamp_q[fwd_slot_i] <= fwd_stamp_i;
    end
    if (complete) begin
      slot_status_q[comp_slot] <= comp_status;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion order
  // ---------------------------------------------------------------------------

  localparam int unsigned CqIdxW = $clog2(NumSlots);

  slot_idx_t                cq_q        [NumSlots];
  logic      [  CqIdxW-1:0] cq_wr_ptr_q;
  logic      [  CqIdxW-1:0] cq_rd_ptr_q;
  logic      [SlotCntW-1:0] cq_count_q;
  slot_idx_t                cq_head;
  logic                     cq_push;
  logic                     cq_pop;

  logic                     out_free;
  logic                     load_queued;
  logic                     load_bypass;

  assign cq_head     = cq_q[cq_rd_ptr_q];
  assign out_free    = !out_valid_q || rsp_ready_i;
  assign load_queued = out_free && cq_count_q != '0;
  assign load_bypass = out_free && cq_count_q == '0 && complete;
  assign cq_push     = complete && !load_bypass;
  assign cq_pop      = load_queued;

  always_ff @(posedge clk_i) begin
    if (cq_push) begin
      cq_q[cq_wr_ptr_q] <= comp_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_wr_ptr_q <= '0;
      cq_rd_ptr_q <= '0;
      cq_count_q  <= '0;
    end else begin
      if (cq_push) begin
        cq_wr_ptr_q <= cq_wr_ptr_q + CqIdxW'(1);
      end
      if (cq_pop) begin
        cq_rd_ptr_q <= cq_rd_ptr_q + CqIdxW'(1);
      end
      cq_count_q <= cq_count_q + SlotCntW'(cq_push) - SlotCntW'(cq_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot data array and output register
  // ---------------------------------------------------------------------------

  // The array's read data is the output register for a queued response. It
  // holds for one cycle only, so a response the host does not take is read
  // again in every cycle it waits.
  logic                       rf_re;
  logic        [SlotIdxW-1:0] rf_raddr;
  data_t                      rf_rdata;
  logic                       out_bypass_q;
  data_t                      bypass_data_q;
  id_t                        out_id_q;
  rsp_status_e                out_status_q;
  stamp_t                     out_stamp_q;
  logic                       out_first_q;

  assign rf_re    = load_queued || (out_valid_q && !rsp_ready_i && !out_bypass_q);
  assign rf_raddr = load_queued ? cq_head : out_slot_q;

  cpt_mcs_rf_1r1w #(
      .Depth(NumSlots),
      .Width(DataW)
  ) u_data (
      .clk_i  (clk_i),
      .we_i   (complete),
      .waddr_i(comp_slot),
      .wdata_i(comp_data),
      .re_i   (rf_re),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_slot_q    <= '0;
      out_bypass_q  <= 1'b0;
      out_id_q      <= '0;
      out_status_q  <= RspOkay;
      out_stamp_q   <= '0;
      out_first_q   <= 1'b0;
      bypass_data_q <= '0;
    end else begin
      out_first_q <= load_queued || load_bypass;
      if (load_queued) begin
        out_valid_q  <= 1'b1;
        out_slot_q   <= cq_head;
        out_bypass_q <= 1'b0;
        out_id_q     <= slot_id_q[cq_head];
        out_status_q <= slot_status_q[cq_head];
        out_stamp_q  <= slot_stamp_q[cq_head];
      end else if (load_bypass) begin
        out_valid_q   <= 1'b1;
        out_slot_q    <= comp_slot;
        out_bypass_q  <= 1'b1;
        out_id_q      <= comp_id;
        out_status_q  <= comp_status;
        out_stamp_q   <= comp_stamp;
        bypass_data_q <= comp_data;
      end else if (release_slot) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign rsp_valid_o  = out_valid_q;
  assign rsp_o.id     = out_id_q;
  assign rsp_o.status = out_status_q;
  assign rsp_o.data   = out_bypass_q ? bypass_data_q : rf_rdata;

  // ---------------------------------------------------------------------------
  // Cycle count and longest read
  // ---------------------------------------------------------------------------

  localparam int unsigned LatencyPad = CountW - StampW;

  stamp_t now_q;
  stamp_t latency_q;
  logic   latency_valid_q;
  stamp_t max_latency_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q           <= '0;
      latency_q       <= '0;
      latency_valid_q <= 1'b0;
      max_latency_q   <= '0;
    end else begin
      now_q           <= now_q + StampW'(1);
      latency_valid_q <= out_first_q;
      latency_q       <= now_q - out_stamp_q;
      if (perf_clear_i) begin
        max_latency_q <= '0;
      end else if (latency_valid_q && latency_q > max_latency_q) begin
        max_latency_q <= latency_q;
      end
    end
  end

  assign now_o         = now_q;
  assign max_latency_o = {{LatencyPad{1'b0}}, max_latency_q};

  // Decoded bursts carry syndromes the response does not use
  logic unused_dec;
  assign unused_dec = ^{dec_i.tag.entry, dec_i.tag.id, dec_i.tag.addr, dec_i.tag.stamp,
                        dec_i.syndrome, dec_i.beat_corr, dec_i.beat_uncorr};

  logic unused_col;
  assign unused_col = ^{col_issue_i.bank, col_issue_i.col, col_issue_i.entry, col_issue_i.addr};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Written slots, for the accounting checks only
  slot_vec_t                done_q;
  logic      [SlotCntW-1:0] free_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      if (complete) begin
        done_q[comp_slot] <= 1'b1;
      end
      if (release_slot) begin
        done_q[out_slot_q] <= 1'b0;
      end
    end
  end

  always_comb begin
    free_count = '0;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      free_count += SlotCntW'(free_q[i]);
    end
  end

  // Channel rules
  `CPT_MCS_ASSERT(RspHeld, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `CPT_MCS_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `CPT_MCS_ASSERT_KNOWN(RspPayloadKnown, rsp_valid_o ? rsp_o : '0)

  // A pick takes the lowest free slot
  `CPT_MCS_ASSERT(PickFree, pick |-> slot_avail_o != '0 && col_issue_i.slot == slot_pick_o)

  // A forward takes a free slot other than the pick's
  `CPT_MCS_ASSERT(FwdFree,
                  fwd_valid_i |-> free_q[fwd_slot_i] && !(pick && fwd_slot_i == slot_pick_o))

  // A decoded host burst writes a reserved slot not yet written
  `CPT_MCS_ASSERT(DecReserved, dec_host |-> !free_q[dec_i.tag.slot] && !done_q[dec_i.tag.slot])

  `CPT_MCS_ASSERT(
      DecMatchesSlot,
      dec_host |-> dec_i.tag.id == slot_id_q[dec_i.tag.slot] && dec_i.tag.stamp == slot_stamp_q[dec_i.tag.slot])

  // The array has one write port
  `CPT_MCS_ASSERT(OneWriter, !(fwd_valid_i && dec_host))

  // A slot is freed once, after it was written
  `CPT_MCS_ASSERT(ReleaseDone, release_slot |-> done_q[out_slot_q] && !free_q[out_slot_q])

  `CPT_MCS_ASSERT(AvailCount, slot_avail_q == free_count)

  // The slot offered for a forward in the previous cycle is offered to nobody now
  `CPT_MCS_ASSERT(HeldNotOffered, !held_free || slot_avail_o < SlotCntW'(2)
                  || (slot_pick_o != held_q && slot_fwd_o != held_q))

  `CPT_MCS_ASSERT(CompletionBounded, cq_count_q <= SlotCntW'(NumSlots))

  `CPT_MCS_COVER(Bypass, load_bypass)
  `CPT_MCS_COVER(QueuedLoad, load_queued)
  `CPT_MCS_COVER(HeldResponse, rsp_valid_o && !rsp_ready_i && !out_bypass_q)
  `CPT_MCS_COVER(AllSlotsTaken, slot_avail_o == '0)
`endif

endmodule
