// Intake and queues against the chain rules, with the picker, the DFI and the
// fill returns as free inputs held to what the interface allows.
//
// Reductions: host and scrub addresses take two values (burst 0 and 1), the
// host byte mask moves in two halves, data and ids are zero, and at most
// three read and three write entries are in use (LiveRd, LiveWr; an
// allocation beyond them is assumed away, so full queues are not reached).
// No decode errors (ROWS_128K set).

module cpt_mcs_queue_fv
  import cpt_mcs_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,

  // Host and scrub requests
  input logic                  req_valid_i,
  input logic                  req_write_i,
  input logic                  req_addr_i,
  input logic [1:0]            req_halves_i,
  input logic                  ack_ready_i,
  input logic                  scrub_valid_i,
  input logic                  scrub_addr_i,
  input logic [SlotCntW-1:0]   slot_avail_i,
  input logic                  rsp_port_busy_i,

  // Picker
  input ent_vec_t              wr_cand_i,
  input logic                  col_valid_i,
  input logic                  col_write_i,
  input ent_idx_t              col_entry_i,

  // DFI write data requests and fill returns
  input logic                  wdata_req_i,
  input logic [WrIdxW-1:0]     wdata_entry_i,
  input logic                  fill_valid_i,
  input logic [WrIdxW-1:0]     fill_entry_i,
  input logic                  fill_scrub_i,
  input logic                  fill_timeout_i,
  input ecc_class_e            fill_class_i
);

  localparam int unsigned LiveRd = 3;
  localparam int unsigned LiveWr = 3;
  localparam int unsigned Live = LiveRd + LiveWr;
  localparam int unsigned FifoW = 2;

  function automatic ent_idx_t live_idx(int unsigned i);
    return i < LiveRd ? ent_idx_t'(i) : ent_idx_t'(RdEntries + i - LiveRd);
  endfunction

  cfg_t cfg;

  always_comb begin
    cfg           = '0;
    cfg.init_done = 1'b1;
    cfg.rows_128k = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Requests, picks and returns
  // ---------------------------------------------------------------------------

  host_req_t  req;
  col_cmd_t   col_issue;
  dec_burst_t dec;

  always_comb begin
    req       = '0;
    req.write = req_write_i;
    req.addr  = addr_t'(req_addr_i);
    req.mask  = {{(MaskW / 2){req_halves_i[1]}}, {(MaskW / 2){req_halves_i[0]}}};
  end

  // ---------------------------------------------------------------------------
  // Intake and queues, joined as in the top
  // ---------------------------------------------------------------------------

  logic                            req_ready;
  logic                            ack_valid;
  wr_ack_t                         ack;
  logic                            scrub_take;
  logic                            scrub_retry;
  logic                            fwd_valid;
  slot_idx_t                       fwd_slot;
  id_t                             fwd_id;
  rsp_status_e                     fwd_status;
  data_t                           fwd_data;
  stamp_t                          fwd_stamp;
  logic                            ev_decode_err;
  logic                            ev_read;
  logic                            ev_write;
  logic                            ev_forward;
  logic                            ev_scrub;
  ent_vec_t                        ent_valid;
  ent_vec_t                        ent_rd;
  ent_vec_t                        ent_wr;
  ent_vec_t                        ent_elig;
  ent_vec_t                        ent_urgent;
  rd_kind_e   [NumEntries-1:0]     ent_kind;
  bank_t      [NumEntries-1:0]     ent_bank;
  row_t       [NumEntries-1:0]     ent_row;
  col_t       [NumEntries-1:0]     ent_col;
  id_t        [NumEntries-1:0]     ent_id;
  addr_t      [NumEntries-1:0]     ent_addr;
  stamp_t     [NumEntries-1:0]     ent_stamp;
  ent_vec_t   [NumEntries-1:0]     ent_older;
  logic       [QCntW-1:0]          wq_count;
  logic       [QCntW-1:0]          rq_count;
  logic                            queue_empty;
  logic                            wdata_valid;
  data_t                           wdata;
  logic                            wdata_poison;
  logic                            ev_row_hit;
  logic                            ev_row_miss;
  logic                            ev_row_conflict;
  logic                            ev_poison;
  logic                            iq_alloc;
  logic                            iq_merge;
  ent_idx_t                        iq_entry;
  mask_t                           iq_mask;
  data_t                           iq_data;
  addr_t                           iq_addr;
  dram_addr_t                      iq_dram;
  id_t                             iq_id;
  stamp_t                          iq_stamp;
  logic                            iq_scrub;
  row_class_e                      iq_class;
  logic                            iq_dep_valid;
  ent_idx_t                        iq_dep;
  logic       [WrIdxW-1:0]         iq_fwd_entry;
  data_t                           iq_fwd_data;
  logic                            iq_busy;
  logic       [WrEntries-1:0]      iq_wr_full;
  logic       [WrEntries-1:0]      iq_wr_picked;
  logic       [WrEntries-1:0]      iq_wr_poison;

  cpt_mcs_intake u_intake (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg),
    .req_valid_i    (req_valid_i),
    .req_ready_o    (req_ready),
    .req_i          (req),
    .ack_valid_o    (ack_valid),
    .ack_ready_i    (ack_ready_i),
    .ack_o          (ack),
    .scrub_valid_i  (scrub_valid_i),
    .scrub_addr_i   (addr_t'(scrub_addr_i)),
    .scrub_take_o   (scrub_take),
    .scrub_retry_o  (scrub_retry),
    .bank_open_i    ('0),
    .bank_row_i     ('0),
    .slot_avail_i   (slot_avail_i),
    .slot_fwd_i     ('0),
    .rsp_port_busy_i(rsp_port_busy_i),
    .fwd_valid_o    (fwd_valid),
    .fwd_slot_o     (fwd_slot),
    .fwd_id_o       (fwd_id),
    .fwd_status_o   (fwd_status),
    .fwd_data_o     (fwd_data),
    .fwd_stamp_o    (fwd_stamp),
    .now_i          ('0),
    .wr_cand_i      (wr_cand_i),
    .ent_valid_i    (ent_valid),
    .ent_addr_i     (ent_addr),
    .ent_older_i    (ent_older),
    .wr_full_i      (iq_wr_full),
    .wr_picked_i    (iq_wr_picked),
    .wr_poison_i    (iq_wr_poison),
    .alloc_o        (iq_alloc),
    .merge_o        (iq_merge),
    .entry_o        (iq_entry),
    .mask_o         (iq_mask),
    .data_o         (iq_data),
    .addr_o         (iq_addr),
    .dram_o         (iq_dram),
    .id_o           (iq_id),
    .stamp_o        (iq_stamp),
    .scrub_o        (iq_scrub),
    .class_o        (iq_class),
    .dep_valid_o    (iq_dep_valid),
    .dep_o          (iq_dep),
    .fwd_entry_o    (iq_fwd_entry),
    .fwd_data_i     (iq_fwd_data),
    .busy_o         (iq_busy),
    .ev_decode_err_o(ev_decode_err),
    .ev_read_o      (ev_read),
    .ev_write_o     (ev_write),
    .ev_forward_o   (ev_forward),
    .ev_scrub_o     (ev_scrub)
  );

  cpt_mcs_queue u_queue (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .now_i            ('0),
    .ent_valid_o      (ent_valid),
    .ent_rd_o         (ent_rd),
    .ent_wr_o         (ent_wr),
    .ent_elig_o       (ent_elig),
    .ent_urgent_o     (ent_urgent),
    .ent_kind_o       (ent_kind),
    .ent_bank_o       (ent_bank),
    .ent_row_o        (ent_row),
    .ent_col_o        (ent_col),
    .ent_id_o         (ent_id),
    .ent_addr_o       (ent_addr),
    .ent_stamp_o      (ent_stamp),
    .ent_older_o      (ent_older),
    .wq_count_o       (wq_count),
    .rq_count_o       (rq_count),
    .empty_o          (queue_empty),
    .wr_cand_i        (wr_cand_i),
    .col_issue_i      (col_issue),
    .wdata_req_i      (wdata_req_i),
    .wdata_entry_i    (wdata_entry_i),
    .wdata_valid_o    (wdata_valid),
    .wdata_o          (wdata),
    .wdata_poison_o   (wdata_poison),
    .dec_i            (dec),
    .ev_row_hit_o     (ev_row_hit),
    .ev_row_miss_o    (ev_row_miss),
    .ev_row_conflict_o(ev_row_conflict),
    .ev_poison_o      (ev_poison),
    .alloc_i          (iq_alloc),
    .merge_i          (iq_merge),
    .entry_i          (iq_entry),
    .mask_i           (iq_mask),
    .data_i           (iq_data),
    .addr_i           (iq_addr),
    .dram_i           (iq_dram),
    .id_i             (iq_id),
    .stamp_i          (iq_stamp),
    .scrub_i          (iq_scrub),
    .class_i          (iq_class),
    .dep_valid_i      (iq_dep_valid),
    .dep_i            (iq_dep),
    .fwd_entry_i      (iq_fwd_entry),
    .fwd_data_o       (iq_fwd_data),
    .intake_busy_i    (iq_busy),
    .wr_full_o        (iq_wr_full),
    .wr_picked_o      (iq_wr_picked),
    .wr_poison_o      (iq_wr_poison)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Picker model: stage 1 registers the entry outputs, stage 2 picks from
  // them and never picks the entry it picked in the cycle before
  // ---------------------------------------------------------------------------

  ent_vec_t valid_q;
  ent_vec_t s1_elig_q;
  ent_vec_t s1_rd_q;
  ent_vec_t s1_wr_q;
  logic     last_valid_q;
  ent_idx_t last_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_elig_q    <= '0;
      s1_rd_q      <= '0;
      s1_wr_q      <= '0;
      last_valid_q <= 1'b0;
      last_entry_q <= '0;
    end else begin
      s1_elig_q    <= ent_elig;
      s1_rd_q      <= ent_rd;
      s1_wr_q      <= ent_wr;
      last_valid_q <= col_valid_i;
      last_entry_q <= col_entry_i;
    end
  end

  logic host_pick;
  logic fill_pick;
  logic write_pick;

  always_comb begin
    col_issue       = '0;
    col_issue.valid = col_valid_i;
    col_issue.write = col_write_i;
    col_issue.entry = col_entry_i;
    col_issue.kind  = col_write_i ? RdHost : ent_kind[col_entry_i];
  end

  assign host_pick  = col_valid_i && !col_write_i && !ent_is_write(col_entry_i);
  assign fill_pick  = col_valid_i && !col_write_i && ent_is_write(col_entry_i);
  assign write_pick = col_valid_i && col_write_i;

  always_comb begin
    assume ((wr_cand_i & ~(valid_q & s1_wr_q & s1_elig_q)) == '0);
    if (col_valid_i) begin
      assume (valid_q[col_entry_i] && s1_elig_q[col_entry_i]);
      assume (!(last_valid_q && last_entry_q == col_entry_i));
      if (col_write_i) begin
        assume (ent_is_write(col_entry_i) && s1_wr_q[col_entry_i] && wr_cand_i[col_entry_i]);
      end else begin
        assume (s1_rd_q[col_entry_i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write entry state from the specification: picked, fill in flight, scrub
  // entry without host bytes
  // ---------------------------------------------------------------------------

  typedef logic [WrEntries-1:0] wr_vec_t;

  wr_vec_t           picked_q;
  wr_vec_t           flight_q;
  wr_vec_t           scrub_bare_q;
  logic [WrIdxW-1:0] col_wr;
  logic [WrIdxW-1:0] intake_wr;
  logic              alloc_write;
  logic              merge_bytes;
  logic              retire;

  assign col_wr      = col_entry_i[WrIdxW-1:0];
  assign intake_wr   = iq_entry[WrIdxW-1:0];
  assign alloc_write = iq_alloc && ent_is_write(iq_entry);
  assign merge_bytes = iq_merge && iq_mask != '0 && intake_wr == fill_entry_i;

  // A scrub entry without host bytes retires on a fill that was not corrected
  assign retire = fill_valid_i && scrub_bare_q[fill_entry_i] && !merge_bytes &&
                  (fill_timeout_i || fill_class_i != EccCorr);

  always_comb begin
    dec                 = '0;
    dec.valid           = fill_valid_i;
    dec.timeout         = fill_timeout_i;
    dec.tag.kind        = fill_scrub_i ? RdScrub : RdFill;
    dec.tag.entry       = {1'b1, fill_entry_i};
    dec.class_          = fill_timeout_i ? EccOkay : fill_class_i;
  end

  always_comb begin
    assume (fill_class_i != ecc_class_e'(2'd3));
    if (fill_valid_i) begin
      assume (flight_q[fill_entry_i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q     <= '0;
      flight_q     <= '0;
      scrub_bare_q <= '0;
    end else begin
      if (write_pick) begin
        picked_q[col_wr] <= 1'b1;
      end
      if (fill_pick) begin
        flight_q[col_wr] <= 1'b1;
      end
      if (fill_valid_i) begin
        flight_q[fill_entry_i] <= 1'b0;
      end
      if (iq_merge && iq_mask != '0) begin
        scrub_bare_q[intake_wr] <= 1'b0;
      end
      if (retire) begin
        scrub_bare_q[fill_entry_i] <= 1'b0;
      end
      if (alloc_write) begin
        picked_q[intake_wr]     <= 1'b0;
        flight_q[intake_wr]     <= 1'b0;
        scrub_bare_q[intake_wr] <= iq_scrub;
      end
    end
  end

  // An entry has issued once its command is picked; a valid read entry has not
  function automatic logic issued(ent_idx_t e, wr_vec_t picked);
    return ent_is_write(e) && picked[e[WrIdxW-1:0]];
  endfunction

  // ---------------------------------------------------------------------------
  // DFI model: write data is asked for in issue order, at any delay
  // ---------------------------------------------------------------------------

  logic [LiveWr-1:0][WrIdxW-1:0] fifo_q;
  logic [FifoW-1:0]              fifo_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q       <= '0;
      fifo_count_q <= '0;
    end else begin
      if (wdata_req_i) begin
        for (int unsigned i = 0; i + 1 < LiveWr; i++) begin
          fifo_q[i] <= fifo_q[i+1];
        end
      end
      if (write_pick) begin
        fifo_q[fifo_count_q - FifoW'(wdata_req_i)] <= col_wr;
      end
      fifo_count_q <= fifo_count_q + FifoW'(write_pick) - FifoW'(wdata_req_i);
    end
  end

  always_comb begin
    if (wdata_req_i) begin
      assume (fifo_count_q != '0 && wdata_entry_i == fifo_q[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment limits
  // ---------------------------------------------------------------------------

  ent_vec_t live_vec;

  always_comb begin
    live_vec = '0;
    for (int unsigned i = 0; i < Live; i++) begin
      live_vec[live_idx(i)] = 1'b1;
    end
    if (iq_alloc) begin
      assume (live_vec[iq_entry]);
    end
  end

  // ---------------------------------------------------------------------------
  // Last cycle's events, for the checks on what the queue keeps
  // ---------------------------------------------------------------------------

  ent_vec_t [Live-1:0] older_q;
  logic              alloc_q;
  ent_idx_t          alloc_entry_q;
  logic              host_pick_q;
  logic              write_pick_q;
  ent_idx_t          pick_entry_q;
  logic              wdata_req_q;
  logic [WrIdxW-1:0] wdata_entry_q;
  logic              retire_q;
  logic [WrIdxW-1:0] retire_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      older_q        <= '0;
      alloc_q        <= 1'b0;
      alloc_entry_q  <= '0;
      host_pick_q    <= 1'b0;
      write_pick_q   <= 1'b0;
      pick_entry_q   <= '0;
      wdata_req_q    <= 1'b0;
      wdata_entry_q  <= '0;
      retire_q       <= 1'b0;
      retire_entry_q <= '0;
    end else begin
      valid_q        <= ent_valid;
      for (int unsigned i = 0; i < Live; i++) begin
        older_q[i] <= ent_older[live_idx(i)];
      end
      alloc_q        <= iq_alloc;
      alloc_entry_q  <= iq_entry;
      host_pick_q    <= host_pick;
      write_pick_q   <= write_pick;
      pick_entry_q   <= col_entry_i;
      wdata_req_q    <= wdata_req_i;
      wdata_entry_q  <= wdata_entry_i;
      retire_q       <= retire;
      retire_entry_q <= fill_entry_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    ent_idx_t e;
    ent_idx_t o;
    ent_idx_t d;
    logic     older_unissued;
    logic     listed;
    e = '0;
    o = '0;
    d = '0;
    older_unissued = 1'b0;
    listed = 1'b0;
    if (rst_ni && !init_q) begin
      // An issue passes no older entry of its address that has not issued:
      // no read ahead of an older write, no write ahead of an older read
      // or write, no fill read ahead of either
      if (col_valid_i) begin
        for (int unsigned j = 0; j < Live; j++) begin
          o = live_idx(j);
          if (o != col_entry_i) begin
            assert (!(ent_valid[o] && ent_addr[o] == ent_addr[col_entry_i] &&
                      ent_older[o][col_entry_i] && !issued(o, picked_q)));
          end
        end
      end
      if (retire) begin
        for (int unsigned j = 0; j < Live; j++) begin
          o = live_idx(j);
          if (o != {1'b1, fill_entry_i}) begin
            assert (!(ent_valid[o] && ent_addr[o] == ent_addr[{1'b1, fill_entry_i}] &&
                      ent_older[o][{1'b1, fill_entry_i}] && !issued(o, picked_q)));
          end
        end
      end

      // No write issues while its fill is in flight
      if (write_pick) begin
        assert (!flight_q[col_wr]);
      end

      // A new entry waits on the youngest entry of its address that has not
      // issued, and on nothing when there is none
      if (iq_alloc) begin
        older_unissued = 1'b0;
        for (int unsigned j = 0; j < Live; j++) begin
          o = live_idx(j);
          if (ent_valid[o] && ent_addr[o] == iq_addr && !issued(o, picked_q)) begin
            older_unissued = 1'b1;
            if (o != iq_dep) begin
              assert (iq_dep_valid && ent_older[o][iq_dep]);
            end
          end
        end
        assert (iq_dep_valid == older_unissued);
        if (iq_dep_valid) begin
          assert (ent_valid[iq_dep] && ent_addr[iq_dep] == iq_addr &&
                  !issued(iq_dep, picked_q));
        end
      end

      // A merge goes into the youngest entry of its address, a write entry
      // that has not issued and is not a write candidate of the picker
      if (iq_merge) begin
        assert (ent_is_write(iq_entry) && ent_valid[iq_entry] && ent_addr[iq_entry] == iq_addr);
        assert (!picked_q[intake_wr] && !wr_cand_i[iq_entry]);
        for (int unsigned j = 0; j < Live; j++) begin
          o = live_idx(j);
          if (o != iq_entry && ent_valid[o] && ent_addr[o] == iq_addr) begin
            assert (ent_older[o][iq_entry]);
          end
        end
      end

      // No entry depends on an issued entry: a waiting entry names a valid
      // older entry of its address that has not issued, or one that issued
      // in the last cycle and releases it now
      for (int unsigned i = 0; i < Live; i++) begin
        e = live_idx(i);
        d = u_queue.dep_q[e];
        if (ent_valid[e]) begin
          assert (ent_elig[e] == !u_queue.dep_valid_q[e]);
          if (u_queue.dep_valid_q[e]) begin
            assert ((ent_valid[d] && ent_addr[d] == ent_addr[e] && ent_older[d][e] &&
                     !issued(d, picked_q)) ||
                    ((host_pick_q || write_pick_q) && pick_entry_q == d) ||
                    (retire_q && d == {1'b1, retire_entry_q}));
          end
        end
      end

      // Write entries free in issue order: the data is asked for while the
      // entry still holds it, and no older issued write of its address is
      // still waiting for its data request
      if (wdata_req_i) begin
        assert (ent_valid[{1'b1, wdata_entry_i}] && picked_q[wdata_entry_i]);
        for (int unsigned w = 0; w < LiveWr; w++) begin
          o = live_idx(LiveRd + w);
          if (WrIdxW'(w) != wdata_entry_i) begin
            assert (!(ent_valid[o] && picked_q[w] &&
                      ent_addr[o] == ent_addr[{1'b1, wdata_entry_i}] &&
                      ent_older[o][{1'b1, wdata_entry_i}]));
          end
        end
      end

      // Invariants for the induction

      // Only the entries in use are ever valid
      assert ((ent_valid & ~live_vec) == '0);

      // Age: a new entry is younger than every entry valid before it, and
      // the order of two entries never changes while both are valid
      for (int unsigned i = 0; i < Live; i++) begin
        for (int unsigned j = 0; j < Live; j++) begin
          e = live_idx(i);
          o = live_idx(j);
          if (i == j && ent_valid[e]) begin
            assert (!ent_older[e][e]);
          end
          if (i != j && ent_valid[e] && ent_valid[o]) begin
            assert (ent_older[e][o] != ent_older[o][e]);
            if (alloc_q && alloc_entry_q == o && valid_q[e]) begin
              assert (ent_older[e][o]);
            end
            if (valid_q[e] && valid_q[o]) begin
              assert (ent_older[e][o] == older_q[i][o]);
            end
            for (int unsigned k = 0; k < Live; k++) begin
              d = live_idx(k);
              if (ent_valid[d] && ent_older[e][o] && ent_older[o][d]) begin
                assert (ent_older[e][d]);
              end
            end
          end
        end
      end

      // An entry leaves only at its pick (read), its data request or a
      // retire (write), and appears only at its allocation
      for (int unsigned i = 0; i < Live; i++) begin
        e = live_idx(i);
        if (valid_q[e] && !ent_valid[e]) begin
          if (ent_is_write(e)) begin
            assert ((wdata_req_q && wdata_entry_q == e[WrIdxW-1:0]) ||
                    (retire_q && retire_entry_q == e[WrIdxW-1:0]));
          end else begin
            assert (host_pick_q && pick_entry_q == e);
          end
        end
        if (!valid_q[e] && ent_valid[e]) begin
          assert (alloc_q && alloc_entry_q == e);
        end
      end

      // Issued writes of one address go out in acceptance order
      for (int unsigned i = 0; i < LiveWr; i++) begin
        for (int unsigned j = 0; j < LiveWr; j++) begin
          if (i < j && FifoW'(j) < fifo_count_q &&
              ent_addr[{1'b1, fifo_q[i]}] == ent_addr[{1'b1, fifo_q[j]}]) begin
            assert (ent_older[{1'b1, fifo_q[i]}][{1'b1, fifo_q[j]}]);
          end
        end
      end

      // Write entry state against the model
      for (int unsigned w = 0; w < WrEntries; w++) begin
        assert (!flight_q[w] || ent_valid[RdEntries+w]);
      end
      for (int unsigned w = 0; w < LiveWr; w++) begin
        e = live_idx(LiveRd + w);
        if (ent_valid[e]) begin
          assert (u_queue.picked_q[w] == picked_q[w]);
          assert (u_queue.flight_q[w] == flight_q[w]);
          assert (!(picked_q[w] && flight_q[w]));
          if (picked_q[w] || flight_q[w]) begin
            assert (!u_queue.dep_valid_q[e]);
          end
          assert (scrub_bare_q[w] == (u_queue.scrub_q[w] && u_queue.hmask_q[w] == '0));
        end
      end
      assert (fifo_count_q <= FifoW'(LiveWr));
      for (int unsigned i = 0; i < LiveWr; i++) begin
        if (FifoW'(i) < fifo_count_q) begin
          assert (fifo_q[i] < WrIdxW'(LiveWr));
          assert (ent_valid[{1'b1, fifo_q[i]}] && picked_q[fifo_q[i]]);
          for (int unsigned j = i + 1; j < LiveWr; j++) begin
            if (FifoW'(j) < fifo_count_q) begin
              assert (fifo_q[i] != fifo_q[j]);
            end
          end
        end
      end
      for (int unsigned w = 0; w < LiveWr; w++) begin
        listed = 1'b0;
        for (int unsigned i = 0; i < LiveWr; i++) begin
          if (FifoW'(i) < fifo_count_q && fifo_q[i] == WrIdxW'(w)) begin
            listed = 1'b1;
          end
        end
        assert (listed == (ent_valid[live_idx(LiveRd + w)] && picked_q[w]));
      end

      // Releases of the last cycle's issue
      assert (u_queue.issue_valid_q == (host_pick_q || write_pick_q));
      if (u_queue.issue_valid_q) begin
        assert (u_queue.issue_idx_q == pick_entry_q);
      end
      assert (u_queue.retire_valid_q == retire_q);
      if (retire_q) begin
        assert (u_queue.retire_idx_q == {1'b1, retire_entry_q});
      end

      // Every older entry of the address that has not issued is at or
      // ahead of the one an entry waits on
      for (int unsigned i = 0; i < Live; i++) begin
        for (int unsigned j = 0; j < Live; j++) begin
          e = live_idx(i);
          o = live_idx(j);
          d = u_queue.dep_q[e];
          if (i != j && ent_valid[e] && ent_valid[o] && ent_addr[o] == ent_addr[e] &&
              ent_older[o][e] && !issued(o, picked_q)) begin
            assert (!issued(e, picked_q) && u_queue.dep_valid_q[e]);
            assert (o == d || ent_older[o][d]);
          end
        end
      end

      // Intake stages compare against the current entries
      assert (!u_intake.hold_q.valid || u_intake.s2_q.valid);
      if (u_intake.s2_q.valid && u_intake.s2_q.scrub) begin
        assert (u_intake.s2_q.mask == '0 && !u_intake.s2_q.write);
      end
      if (u_intake.hold_q.valid && u_intake.hold_q.scrub) begin
        assert (u_intake.hold_q.mask == '0 && !u_intake.hold_q.write);
      end
      for (int unsigned i = 0; i < Live; i++) begin
        e = live_idx(i);
        if (u_intake.s2_q.valid) begin
          assert ((u_intake.s2_q.match[e] && ent_valid[e]) ==
                  (ent_valid[e] && ent_addr[e] == u_intake.s2_q.addr));
        end
        if (u_intake.hold_q.valid) begin
          assert ((u_intake.hold_q.match[e] && ent_valid[e]) ==
                  (ent_valid[e] && ent_addr[e] == u_intake.hold_q.addr));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  logic chain_three;
  logic fill_dep_read;
  logic fill_dep_write;
  logic release_now;

  always_comb begin
    ent_idx_t e;
    ent_idx_t o;
    ent_idx_t d;
    chain_three    = 1'b0;
    fill_dep_read  = 1'b0;
    fill_dep_write = 1'b0;
    for (int unsigned i = 0; i < Live; i++) begin
      for (int unsigned j = 0; j < Live; j++) begin
        e = live_idx(i);
        o = live_idx(j);
        d = u_queue.dep_q[o];
        if (ent_valid[e] && ent_valid[o] && u_queue.dep_valid_q[e] && u_queue.dep_q[e] == o &&
            u_queue.dep_valid_q[o] && ent_valid[d] && ent_addr[d] == ent_addr[e]) begin
          chain_three = 1'b1;
          if (ent_is_write(d) && flight_q[d[WrIdxW-1:0]] && ent_is_write(e)) begin
            fill_dep_write = 1'b1;
          end
        end
        if (ent_valid[e] && u_queue.dep_valid_q[e] && u_queue.dep_q[e] == o &&
            ent_is_write(o) && flight_q[o[WrIdxW-1:0]]) begin
          fill_dep_read = 1'b1;
        end
      end
    end
  end

  assign release_now = (host_pick_q || write_pick_q) &&
                       |(ent_valid & u_queue.dep_valid_q & u_queue.release_vec);

  always_comb begin
    if (rst_ni && !init_q) begin
      cover (chain_three);
      cover (fill_dep_read);
      cover (fill_dep_write);
      cover (release_now);
      cover (retire);
      cover (iq_merge && flight_q[intake_wr]);
      cover (wdata_req_i && fifo_count_q == FifoW'(2));
      cover (ent_valid == live_vec);
    end
  end

endmodule
