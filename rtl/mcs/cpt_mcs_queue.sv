// Scheduler read and write queues
//
// Sixteen read entries and sixteen write entries hold the decoded request,
// at most one dependency and their place in the age matrix, and the write
// entries hold 256 bits of data with a host byte mask, a fill state, a
// poison mark and the scrub flag. Intake writes entries at the end of its
// stage 2, the picker's column command and the decoded fill bursts move them
// on, and the DFI unit frees a write entry by reading its data. Every output
// toward the picker comes from a flop.

module cpt_mcs_queue
  import cpt_mcs_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input cfg_t   cfg_i,
    input stamp_t now_i,

    // Entries toward the picker
    output ent_vec_t                  ent_valid_o,
    output ent_vec_t                  ent_rd_o,
    output ent_vec_t                  ent_wr_o,
    output ent_vec_t                  ent_elig_o,
    output ent_vec_t                  ent_urgent_o,
    output rd_kind_e [NumEntries-1:0] ent_kind_o,
    output bank_t    [NumEntries-1:0] ent_bank_o,
    output row_t     [NumEntries-1:0] ent_row_o,
    output col_t     [NumEntries-1:0] ent_col_o,
    output id_t      [NumEntries-1:0] ent_id_o,
    output addr_t    [NumEntries-1:0] ent_addr_o,
    output stamp_t   [NumEntries-1:0] ent_stamp_o,
    output ent_vec_t [NumEntries-1:0] ent_older_o,
    output logic     [     QCntW-1:0] wq_count_o,
    output logic     [     QCntW-1:0] rq_count_o,
    output logic                      empty_o,

    // Picker
    input ent_vec_t wr_cand_i,
    input col_cmd_t col_issue_i,

    // Write data toward the DFI unit
    input  logic               wdata_req_i,
    input  logic  [WrIdxW-1:0] wdata_entry_i,
    output logic               wdata_valid_o,
    output data_t              wdata_o,
    output logic               wdata_poison_o,

    // Decoded bursts, of which fills and scrubs are taken here
    input dec_burst_t dec_i,

    // Entry writes from intake
    input  logic                       alloc_i,
    input  logic                       merge_i,
    input  ent_idx_t                   entry_i,
    input  mask_t                      mask_i,
    input  data_t                      data_i,
    input  addr_t                      addr_i,
    input  dram_addr_t                 dram_i,
    input  id_t                        id_i,
    input  stamp_t                     stamp_i,
    input  logic                       scrub_i,
    input  row_class_e                 class_i,
    input  logic                       dep_valid_i,
    input  ent_idx_t                   dep_i,
    input  logic       [   WrIdxW-1:0] fwd_entry_i,
    output data_t                      fwd_data_o,
    input  logic                       intake_busy_i,
    output logic       [WrEntries-1:0] wr_full_o,
    output logic       [WrEntries-1:0] wr_picked_o,
    output logic       [WrEntries-1:0] wr_poison_o,

    // Events
    output logic ev_row_hit_o,
    output logic ev_row_miss_o,
    output logic ev_row_conflict_o,
    output logic ev_poison_o
);

  `include "cpt_mcs_assert.svh"

  typedef logic [WrEntries-1:0] wr_vec_t;

  localparam int unsigned ByteW = 8;

  function automatic logic [QCntW-1:0] count_ones(logic [RdEntries-1:0] vec);
    logic [QCntW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < RdEntries; i++) begin
      count = count + QCntW'(vec[i]);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // Every entry
  ent_vec_t                    valid_q;
  addr_t      [NumEntries-1:0] addr_q;
  dram_addr_t [NumEntries-1:0] dram_q;
  id_t        [NumEntries-1:0] id_q;
  stamp_t     [NumEntries-1:0] stamp_q;
  row_class_e [NumEntries-1:0] class_q;
  ent_vec_t                    dep_valid_q;
  ent_idx_t   [NumEntries-1:0] dep_q;
  ent_vec_t   [NumEntries-1:0] older_q;
  ent_vec_t                    aged_q;

  // Write entries
  wr_vec_t                     picked_q;
  wr_vec_t                     flight_q;
  wr_vec_t                     filled_q;
  wr_vec_t                     full_q;
  wr_vec_t                     poison_q;
  wr_vec_t                     scrub_q;
  wr_vec_t                     counted_q;
  mask_t      [ WrEntries-1:0] hmask_q;
  data_t      [ WrEntries-1:0] data_q;

  // Host data written into the array one cycle late
  wr_vec_t                     host_wr_q;
  mask_t                       host_mask_q;
  data_t                       host_data_q;

  // Issues whose dependants are released in the next cycle
  logic                        issue_valid_q;
  ent_idx_t                    issue_idx_q;
  logic                        retire_valid_q;
  ent_idx_t                    retire_idx_q;

  // Outputs toward the picker
  ent_vec_t                    rd_q;
  ent_vec_t                    wr_q;
  ent_vec_t                    elig_q;
  ent_vec_t                    urgent_q;
  rd_kind_e   [NumEntries-1:0] kind_q;
  logic       [     QCntW-1:0] wq_count_q;
  logic       [     QCntW-1:0] rq_count_q;

  // ---------------------------------------------------------------------------
  // Events of this cycle
  // ---------------------------------------------------------------------------

  ent_vec_t                    alloc_vec;
  wr_vec_t                     merge_vec;
  ent_vec_t                    col_vec;
  logic                        host_pick;
  logic                        fill_pick;
  logic                        write_pick;
  wr_vec_t                     fill_pick_vec;
  wr_vec_t                     write_pick_vec;
  wr_vec_t                     wdata_vec;

  assign alloc_vec      = alloc_i ? ent_vec_t'(1) << entry_i : '0;
  assign merge_vec      = merge_i ? wr_vec_t'(1) << entry_i[WrIdxW-1:0] : '0;
  assign col_vec        = col_issue_i.valid ? ent_vec_t'(1) << col_issue_i.entry : '0;
  assign host_pick      = col_issue_i.valid && !col_issue_i.write && col_issue_i.kind == RdHost;
  assign fill_pick      = col_issue_i.valid && !col_issue_i.write && col_issue_i.kind != RdHost;
  assign write_pick     = col_issue_i.valid && col_issue_i.write;
  assign fill_pick_vec  = fill_pick ? col_vec[NumEntries-1:RdEntries] : '0;
  assign write_pick_vec = write_pick ? col_vec[NumEntries-1:RdEntries] : '0;
  assign wdata_vec      = wdata_req_i ? wr_vec_t'(1) << wdata_entry_i : '0;

  // Fill burst. A merge into the same entry in this cycle counts as host
  // bytes already, so its bytes win and the fill writes only outside both.
  logic                 fill_ret;
  logic    [WrIdxW-1:0] fill_entry;
  wr_vec_t              fill_vec;
  logic                 fill_bad;
  logic                 fill_corr;
  mask_t                fill_host;
  logic                 fill_scrub_only;
  logic                 fill_retire;
  logic                 fill_poison;
  mask_t                fill_bytes;

  assign fill_ret        = dec_i.valid && dec_i.tag.kind != RdHost;
  assign fill_entry      = dec_i.tag.entry[WrIdxW-1:0];
  assign fill_vec        = fill_ret ? wr_vec_t'(1) << fill_entry : '0;
  assign fill_bad        = dec_i.timeout || dec_i.class_ == EccUncorr;
  assign fill_corr       = !dec_i.timeout && dec_i.class_ == EccCorr;
  assign fill_host       = hmask_q[fill_entry] | (merge_vec[fill_entry] ? mask_i : '0);
  assign fill_scrub_only = scrub_q[fill_entry] && fill_host == '0;

  // A scrub entry without host bytes is written back only when the burst
  // was corrected, and otherwise retires with no write
  assign fill_retire     = fill_ret && fill_scrub_only && !fill_corr;
  assign fill_poison     = fill_ret && !fill_scrub_only && fill_bad && !(&fill_host);
  assign fill_bytes      = fill_scrub_only ? '1 : ~fill_host;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  ent_vec_t free_vec;
  ent_vec_t valid_d;

  assign free_vec = (host_pick ? col_vec : '0)
                  | {wdata_vec | (fill_retire ? fill_vec : '0), {RdEntries{1'b0}}};
  assign valid_d = (valid_q & ~free_vec) | alloc_vec;

  // Dependants of an issue are released in the cycle after it
  ent_vec_t release_vec;
  ent_vec_t dep_valid_d;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      release_vec[e] = (issue_valid_q && dep_q[e] == issue_idx_q)
                     || (retire_valid_q && dep_q[e] == retire_idx_q);
      if (alloc_vec[e]) begin
        dep_valid_d[e] = dep_valid_i;
      end else begin
        dep_valid_d[e] = dep_valid_q[e] && !release_vec[e] && valid_d[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      addr_q  <= '0;
      dram_q  <= '0;
      id_q    <= '0;
      stamp_q <= '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        class_q[e] <= RowHit;
      end
      dep_valid_q    <= '0;
      dep_q          <= '0;
      issue_valid_q  <= 1'b0;
      issue_idx_q    <= '0;
      retire_valid_q <= 1'b0;
      retire_idx_q   <= '0;
    end else begin
      valid_q        <= valid_d;
      dep_valid_q    <= dep_valid_d;
      issue_valid_q  <= host_pick || write_pick;
      issue_idx_q    <= col_issue_i.entry;
      retire_valid_q <= fill_retire;
      retire_idx_q   <= {1'b1, fill_entry};
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (alloc_vec[e]) begin
          addr_q[e]  <= addr_i;
          dram_q[e]  <= dram_i;
          id_q[e]    <= id_i;
          stamp_q[e] <= stamp_i;
          class_q[e] <= class_i;
          dep_q[e]   <= dep_i;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Age matrix: older_q[i][j] is set when entry i is older than entry j
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumEntries; i++) begin
        for (int unsigned j = 0; j < NumEntries; j++) begin
          if (alloc_vec[i]) begin
            older_q[i][j] <= 1'b0;
          end else if (alloc_vec[j]) begin
            older_q[i][j] <= valid_q[i];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write entries: mask, fill state, poison and data
  // ---------------------------------------------------------------------------

  mask_t   [WrEntries-1:0] hmask_d;
  wr_vec_t                 host_full_d;
  wr_vec_t                 picked_d;
  wr_vec_t                 flight_d;
  wr_vec_t                 filled_d;
  wr_vec_t                 full_d;
  wr_vec_t                 poison_d;
  wr_vec_t                 scrub_d;
  wr_vec_t                 counted_d;

  always_comb begin
    for (int unsigned w = 0; w < WrEntries; w++) begin
      logic fresh;
      fresh = alloc_vec[RdEntries+w];
      if (fresh) begin
        hmask_d[w] = mask_i;
      end else if (merge_vec[w]) begin
        hmask_d[w] = hmask_q[w] | mask_i;
      end else begin
        hmask_d[w] = hmask_q[w];
      end
      host_full_d[w] = &hmask_d[w];
      picked_d[w]    = !fresh && (picked_q[w] || write_pick_vec[w]);
      flight_d[w]    = !fresh && (flight_q[w] || fill_pick_vec[w]) && !fill_vec[w];
      filled_d[w]    = !fresh && (filled_q[w] || (fill_vec[w] && !fill_retire));
      full_d[w]      = host_full_d[w] || filled_d[w];
      poison_d[w]    = !fresh && !host_full_d[w] && (poison_q[w] || (fill_vec[w] && fill_poison));
      scrub_d[w]     = fresh ? scrub_i : scrub_q[w];
      counted_d[w]   = !fresh && (counted_q[w] || fill_pick_vec[w] || write_pick_vec[w]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmask_q   <= '0;
      picked_q  <= '0;
      flight_q  <= '0;
      filled_q  <= '0;
      full_q    <= '0;
      poison_q  <= '0;
      scrub_q   <= '0;
      counted_q <= '0;
    end else begin
      hmask_q   <= hmask_d;
      picked_q  <= picked_d;
      flight_q  <= flight_d;
      filled_q  <= filled_d;
      full_q    <= full_d;
      poison_q  <= poison_d;
      scrub_q   <= scrub_d;
      counted_q <= counted_d;
    end
  end

  // Host bytes of an allocation or a merge are registered and written into
  // the array in the next cycle, because the entry choice of intake arrives
  // late and fans out to every byte enable. The readers below take the
  // registered bytes over the array's in that cycle. A fill in the same
  // cycle writes only bytes outside the host mask, which then already holds
  // the registered bytes, so the two never meet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_wr_q <= '0;
    end else begin
      host_wr_q <= alloc_vec[NumEntries-1:RdEntries] | merge_vec;
    end
  end

  always_ff @(posedge clk_i) begin
    host_mask_q <= mask_i;
    host_data_q <= data_i;
  end

  // Data array in flops, with a write enable per byte
  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < WrEntries; w++) begin
      for (int unsigned b = 0; b < MaskW; b++) begin
        if (host_wr_q[w] && host_mask_q[b]) begin
          data_q[w][b*ByteW+:ByteW] <= host_data_q[b*ByteW+:ByteW];
        end else if (fill_vec[w] && !fill_retire && fill_bytes[b]) begin
          data_q[w][b*ByteW+:ByteW] <= dec_i.data[b*ByteW+:ByteW];
        end
      end
    end
  end

  // Array read with the host bytes of the last cycle
  function automatic data_t read_data(logic [WrIdxW-1:0] entry);
    data_t word;
    word = data_q[entry];
    if (host_wr_q[entry]) begin
      for (int unsigned b = 0; b < MaskW; b++) begin
        if (host_mask_q[b]) begin
          word[b*ByteW+:ByteW] = host_data_q[b*ByteW+:ByteW];
        end
      end
    end
    return word;
  endfunction

  `CPT_MCS_ASSERT(HostWriteApartFromFill,
                  !(fill_ret && !fill_retire && host_wr_q[fill_entry]
                    && |(host_mask_q & fill_bytes)))

  // ---------------------------------------------------------------------------
  // Outputs toward the picker
  // ---------------------------------------------------------------------------

  // Waited-on entries, from the registered dependencies
  ent_vec_t waited;
  ent_vec_t age_hit;

  always_comb begin
    waited = '0;
    for (int unsigned f = 0; f < NumEntries; f++) begin
      if (valid_q[f] && dep_valid_q[f]) begin
        waited = waited | (ent_vec_t'(1) << dep_q[f]);
      end
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      age_hit[e] = stamp_t'(now_i - stamp_q[e]) >= cfg_i.age_limit;
    end
  end

  ent_vec_t                  rd_d;
  ent_vec_t                  wr_d;
  rd_kind_e [NumEntries-1:0] kind_d;

  always_comb begin
    for (int unsigned e = 0; e < RdEntries; e++) begin
      rd_d[e]   = valid_d[e];
      wr_d[e]   = 1'b0;
      kind_d[e] = RdHost;
    end
    for (int unsigned w = 0; w < WrEntries; w++) begin
      logic waiting;
      waiting = picked_d[w] || flight_d[w];
      rd_d[RdEntries+w] = valid_d[RdEntries+w] && !full_d[w] && !waiting;
      wr_d[RdEntries+w] = valid_d[RdEntries+w] && full_d[w] && !waiting;
      kind_d[RdEntries+w] = (scrub_d[w] && hmask_d[w] == '0) ? RdScrub : RdFill;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q     <= '0;
      wr_q     <= '0;
      elig_q   <= '0;
      aged_q   <= '0;
      urgent_q <= '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        kind_q[e] <= RdHost;
      end
      wq_count_q <= '0;
      rq_count_q <= '0;
    end else begin
      rd_q       <= rd_d;
      wr_q       <= wr_d;
      elig_q     <= ~dep_valid_d;
      aged_q     <= valid_d & ~alloc_vec & (aged_q | age_hit);
      urgent_q   <= valid_d & ~alloc_vec & (aged_q | age_hit | waited);
      kind_q     <= kind_d;
      // Counted from the registered state, a cycle behind, to keep the
      // picker's late issue out of the adder tree
      wq_count_q <= count_ones(valid_q[NumEntries-1:RdEntries]);
      rq_count_q <= count_ones(valid_q[RdEntries-1:0]);
    end
  end

  assign ent_valid_o  = valid_q;
  assign ent_rd_o     = rd_q;
  assign ent_wr_o     = wr_q;
  assign ent_elig_o   = elig_q;
  assign ent_urgent_o = urgent_q;
  assign ent_kind_o   = kind_q;
  assign ent_older_o  = older_q;
  assign ent_addr_o   = addr_q;
  assign ent_id_o     = id_q;
  assign ent_stamp_o  = stamp_q;
  assign wq_count_o   = wq_count_q;
  assign rq_count_o   = rq_count_q;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      ent_bank_o[e] = dram_q[e].bank;
      ent_row_o[e]  = dram_q[e].row;
      ent_col_o[e]  = dram_q[e].col;
    end
  end

  // ---------------------------------------------------------------------------
  // Intake side
  // ---------------------------------------------------------------------------

  assign fwd_data_o  = read_data(fwd_entry_i);
  assign wr_full_o   = full_q;
  assign wr_picked_o = picked_q;
  assign wr_poison_o = poison_q;
  assign empty_o     = valid_q == '0 && !intake_busy_i;

  // ---------------------------------------------------------------------------
  // Write data toward the DFI unit, registered
  // ---------------------------------------------------------------------------

  logic  wdata_valid_q;
  data_t wdata_q;
  logic  wdata_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_valid_q  <= 1'b0;
      wdata_poison_q <= 1'b0;
    end else begin
      wdata_valid_q <= wdata_req_i;
      if (wdata_req_i) begin
        wdata_poison_q <= poison_q[wdata_entry_i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wdata_req_i) begin
      wdata_q <= read_data(wdata_entry_i);
    end
  end

  assign wdata_valid_o  = wdata_valid_q;
  assign wdata_o        = wdata_q;
  assign wdata_poison_o = wdata_poison_q;

  // ---------------------------------------------------------------------------
  // Events: the row class counts at the entry's first column command
  // ---------------------------------------------------------------------------

  logic       class_count;
  row_class_e col_class;

  assign class_count = host_pick || fill_pick
                     || (write_pick && !counted_q[col_issue_i.entry[WrIdxW-1:0]]);
  assign col_class = class_q[col_issue_i.entry];

  assign ev_row_hit_o = class_count && col_class == RowHit;
  assign ev_row_miss_o = class_count && col_class == RowMiss;
  assign ev_row_conflict_o = class_count && col_class == RowConflict;
  assign ev_poison_o = fill_poison;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic     [WrIdxW-1:0] col_wr;
  logic     [WrIdxW-1:0] entry_wr;
  ent_vec_t              dep_ok;
  ent_vec_t              order_ok;
  wr_vec_t               host_full_q;

  always_comb begin
    for (int unsigned w = 0; w < WrEntries; w++) begin
      host_full_q[w] = &hmask_q[w];
    end
  end

  assign col_wr   = col_issue_i.entry[WrIdxW-1:0];
  assign entry_wr = entry_i[WrIdxW-1:0];

  // A dependency names a valid older entry of the address, or one whose
  // issue releases it in this cycle
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      dep_ok[e] = !(valid_q[e] && dep_valid_q[e]) || release_vec[e]
               || (valid_q[dep_q[e]] && addr_q[dep_q[e]] == addr_q[e] && older_q[dep_q[e]][e]);
    end
  end

  // A write command never passes an older unissued write of its address
  always_comb begin
    for (int unsigned w = 0; w < WrEntries; w++) begin
      order_ok[RdEntries+w] = !(valid_q[RdEntries+w] && !picked_q[w]
                                && addr_q[RdEntries+w] == addr_q[col_issue_i.entry]
                                && older_q[RdEntries+w][col_issue_i.entry]);
    end
    order_ok[RdEntries-1:0] = '1;
  end

  // Intake writes
  `CPT_MCS_ASSERT(AllocOrMerge, !(alloc_i && merge_i))
  `CPT_MCS_ASSERT(AllocIntoFree, alloc_i |-> !valid_q[entry_i])
  `CPT_MCS_ASSERT(MergeIntoLive,
                  merge_i |-> ent_is_write(entry_i
                  ) && valid_q[entry_i] && !picked_q[entry_wr] && !wr_cand_i[entry_i])
  `CPT_MCS_ASSERT(ScrubIsWrite, alloc_i && scrub_i |-> ent_is_write(entry_i) && mask_i == '0)

  // Picks
  `CPT_MCS_ASSERT(
      HostPickLive,
      host_pick |-> !ent_is_write(col_issue_i.entry
      ) && valid_q[col_issue_i.entry] && rd_q[col_issue_i.entry] && !dep_valid_q[col_issue_i.entry])
  `CPT_MCS_ASSERT(
      FillPickLive,
      fill_pick |-> ent_is_write(col_issue_i.entry
      ) && valid_q[col_issue_i.entry] && !picked_q[col_wr] && !flight_q[col_wr] && !filled_q[col_wr] && !dep_valid_q[col_issue_i.entry])
  `CPT_MCS_ASSERT(
      WritePickLive,
      write_pick |-> ent_is_write(col_issue_i.entry
      ) && valid_q[col_issue_i.entry] && full_q[col_wr] && !picked_q[col_wr] && !flight_q[col_wr] && !dep_valid_q[col_issue_i.entry])
  `CPT_MCS_ASSERT(WriteOrder, write_pick |-> &order_ok)

  // Fills and write data
  `CPT_MCS_ASSERT(FillForWaitingEntry,
                  fill_ret |-> valid_q[{1'b1, fill_entry}] && flight_q[fill_entry])
  `CPT_MCS_ASSERT(WdataOfPicked,
                  wdata_req_i |-> valid_q[{1'b1, wdata_entry_i}] && picked_q[wdata_entry_i])
  `CPT_MCS_ASSERT(PoisonMissesBytes, (poison_q & host_full_q) == '0)
  `CPT_MCS_ASSERT(PoisonAfterFill, (poison_q & ~filled_q) == '0)

  // Dependencies and age
  `CPT_MCS_ASSERT(DependencyTarget, &dep_ok)
  `CPT_MCS_ASSERT_KNOWN(EntValidKnown, ent_valid_o)
  `CPT_MCS_ASSERT_KNOWN(WdataValidKnown, wdata_valid_o)

  for (genvar i = 0; i < NumEntries; i++) begin : g_age
    for (genvar j = i + 1; j < NumEntries; j++) begin : g_pair
      `CPT_MCS_ASSERT(AgeOrder, valid_q[i] && valid_q[j] |-> older_q[i][j] != older_q[j][i])
    end
  end

  `CPT_MCS_COVER(CoverFillMerge, fill_ret && merge_vec[fill_entry])
  `CPT_MCS_COVER(CoverPoison, fill_poison)
  `CPT_MCS_COVER(CoverScrubRetire, fill_retire)
  `CPT_MCS_COVER(CoverScrubWriteBack, fill_ret && fill_scrub_only && fill_corr)
  `CPT_MCS_COVER(CoverRelease, issue_valid_q && |(dep_valid_q & release_vec))
  `CPT_MCS_COVER(CoverQueuesFull, valid_q == '1)

  // Chain order: an issue or a retire passes no older entry of its address
  // that has not issued, no dependency names an issued write, and the write
  // data of one address is asked for in acceptance order
  ent_idx_t              retire_entry;
  ent_vec_t              pick_pass_ok;
  ent_vec_t              retire_pass_ok;
  ent_vec_t              dep_unissued;
  wr_vec_t               wdata_order_ok;

  assign retire_entry = {1'b1, fill_entry};

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      logic issued;
      issued = ent_is_write(ent_idx_t'(e)) && picked_q[WrIdxW'(e)];
      pick_pass_ok[e] = !(valid_q[e] && !issued && ent_idx_t'(e) != col_issue_i.entry
                          && addr_q[e] == addr_q[col_issue_i.entry]
                          && older_q[e][col_issue_i.entry]);
      retire_pass_ok[e] = !(valid_q[e] && !issued && ent_idx_t'(e) != retire_entry
                            && addr_q[e] == addr_q[retire_entry] && older_q[e][retire_entry]);
      dep_unissued[e] = !(valid_q[e] && dep_valid_q[e]) || release_vec[e]
                     || !(ent_is_write(dep_q[e]) && picked_q[dep_q[e][WrIdxW-1:0]]);
    end
    for (int unsigned w = 0; w < WrEntries; w++) begin
      wdata_order_ok[w] = !(valid_q[RdEntries+w] && picked_q[w] && WrIdxW'(w) != wdata_entry_i
                            && addr_q[RdEntries+w] == addr_q[{1'b1, wdata_entry_i}]
                            && older_q[RdEntries+w][{1'b1, wdata_entry_i}]);
    end
  end

  `CPT_MCS_ASSERT(PickInChainOrder, col_issue_i.valid |-> &pick_pass_ok)
  `CPT_MCS_ASSERT(RetireInChainOrder, fill_retire |-> &retire_pass_ok)
  `CPT_MCS_ASSERT(DependencyNotIssued, &dep_unissued)
  `CPT_MCS_ASSERT(WdataInAcceptOrder, wdata_req_i |-> &wdata_order_ok)
`endif

  // The queue reads only AGE_LIMIT of the configuration
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, col_issue_i.bank, col_issue_i.col, col_issue_i.slot, col_issue_i.id,
                           col_issue_i.addr, col_issue_i.stamp, dec_i.tag.slot, dec_i.tag.id,
                           dec_i.tag.addr, dec_i.tag.stamp, dec_i.tag.entry[EntIdxW-1],
                           dec_i.syndrome, dec_i.beat_corr, dec_i.beat_uncorr, wr_cand_i};

endmodule
