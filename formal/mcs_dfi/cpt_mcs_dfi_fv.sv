// DFI unit: in-flight tag queue bounds, answers in push order and the read window rule

module cpt_mcs_dfi_fv
  import cpt_mcs_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [4:0]                 wr_delay_i,
    input logic [4:0]                 rden_delay_i,
    input logic [5:0]                 rd_latency_i,
    input logic [2:0]                 rd_slack_i,
    input logic [7:0]                 rd_timeout_i,
    input logic [1:0]                 row_phase_i,
    input logic [1:0]                 rd_phase_i,
    input logic [1:0]                 wr_phase_i,
    input row_cmd_t                   row_issue_i,
    input logic                       col_valid_i,
    input logic                       col_write_i,
    input bank_t                      col_bank_i,
    input col_t                       col_col_i,
    input logic [WrIdxW-1:0]          col_entry_i,
    input logic                       window_i,
    input logic                       cke_i,
    input logic                       reset_n_i,
    input logic [NumPhases-1:0]       dfi_rddata_valid_i,
    input dfi_data_t                  dfi_rddata_i,
    input logic                       enc_valid_i,
    input logic                       track_i
);

  // Tags carry a push number in the low bits of the stamp and nothing else,
  // so the tag memory holds only what the ordering needs.
  localparam int unsigned SeqW = 6;

  typedef logic [SeqW-1:0] seq_t;

  cfg_t                             cfg;
  col_cmd_t                         col_issue;
  dfi_cmd_t  [NumPhases-1:0]        dfi_cmd;
  logic      [NumPhases-1:0]        dfi_wrdata_en;
  dfi_data_t                        dfi_wrdata;
  logic      [NumPhases-1:0]        dfi_rddata_en;
  logic                             wdata_req;
  logic      [WrIdxW-1:0]           wdata_entry;
  rd_burst_t                        rd_burst;
  logic                             rd_stop;
  logic                             inflight_full;
  logic                             idle;
  logic                             resync;
  logic                             ev_rd_timeout;
  logic                             ev_rd_spurious;
  seq_t                             push_seq_q;
  seq_t                             pop_seq_q;
  seq_t                             answer_seq_q;

  always_comb begin
    cfg            = '0;
    cfg.wr_delay   = wr_delay_i;
    cfg.rden_delay = rden_delay_i;
    cfg.rd_latency = rd_latency_i;
    cfg.rd_slack   = rd_slack_i;
    cfg.rd_timeout = rd_timeout_i;
    cfg.row_phase  = row_phase_i;
    cfg.rd_phase   = rd_phase_i;
    cfg.wr_phase   = wr_phase_i;
  end

  always_comb begin
    col_issue       = '0;
    col_issue.valid = col_valid_i;
    col_issue.write = col_write_i;
    col_issue.bank  = col_bank_i;
    col_issue.col   = col_col_i;
    col_issue.entry = ent_idx_t'(col_entry_i);
    col_issue.stamp = stamp_t'(push_seq_q);
  end

  cpt_mcs_dfi u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .row_issue_i       (row_issue_i),
      .col_issue_i       (col_issue),
      .window_i          (window_i),
      .cke_i             (cke_i),
      .reset_n_i         (reset_n_i),
      .dfi_cmd_o         (dfi_cmd),
      .dfi_wrdata_en_o   (dfi_wrdata_en),
      .dfi_wrdata_o      (dfi_wrdata),
      .dfi_rddata_en_o   (dfi_rddata_en),
      .dfi_rddata_valid_i(dfi_rddata_valid_i),
      .dfi_rddata_i      (dfi_rddata_i),
      .wdata_req_o       (wdata_req),
      .wdata_entry_o     (wdata_entry),
      .enc_valid_i       (enc_valid_i),
      .enc_beats_i       ('0),
      .rd_burst_o        (rd_burst),
      .rd_stop_o         (rd_stop),
      .inflight_full_o   (inflight_full),
      .idle_o            (idle),
      .resync_o          (resync),
      .ev_rd_timeout_o   (ev_rd_timeout),
      .ev_rd_spurious_o  (ev_rd_spurious)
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

  // Configuration, held constant since it only changes on an idle block.
  // We keep RD_LATENCY to 40 and RD_SLACK to 3 so the proof stays short; a
  // latency of 40 still lets 32 reads be in flight. The window task fixes
  // RD_LATENCY (WINDOW_LATENCY) so that its bounded depth reaches several
  // windows. The unit only adds the latency to the push cycle.
  cfg_t cfg_q;
  logic [1:0] req_pipe_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg;
  end

  always_comb begin
    if (!init_q) begin
      assume (cfg == cfg_q);
    end
    assume (wr_delay_i >= 5'd3);
    assume (rd_latency_i <= 6'd40);
    assume (rd_slack_i <= 3'd3);
`ifdef WINDOW_LATENCY
    assume (rd_latency_i == 6'(`WINDOW_LATENCY));
`endif
    assume (9'(rd_timeout_i) >= 9'(rd_latency_i) + 9'(rd_slack_i) + 9'd4);
    assume (row_phase_i != rd_phase_i);
    assume (row_phase_i != wr_phase_i);
  end

  // The queue and the encoder answer a data request two cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pipe_q <= '0;
    end else begin
      req_pipe_q <= {req_pipe_q[0], wdata_req};
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (enc_valid_i == req_pipe_q[1]);
    end
  end

  // The picker: nothing in a window, no read while stopped or full. The
  // window task also takes the picker's read spacing of more than RD_SLACK
  // cycles, which formal/mcs_pick proves.
  logic [2:0] since_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_read_q <= '1;
    end else if (col_valid_i && !col_write_i) begin
      since_read_q <= 3'd1;
    end else if (since_read_q != '1) begin
      since_read_q <= since_read_q + 3'd1;
    end
  end

  always_comb begin
    if (window_i) begin
      assume (!row_issue_i.valid && !col_valid_i);
    end
    if (col_valid_i && !col_write_i) begin
      assume (!rd_stop && !inflight_full);
`ifdef READ_WINDOW
      assume (since_read_q > rd_slack_i);
`endif
    end
  end

  // Push, pop and answer counts
  logic rd_push;

  assign rd_push = col_valid_i && !col_write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q   <= '0;
      pop_seq_q    <= '0;
      answer_seq_q <= '0;
    end else begin
      push_seq_q   <= push_seq_q + seq_t'(rd_push);
      pop_seq_q    <= pop_seq_q + seq_t'(u_dut.pop);
      answer_seq_q <= answer_seq_q + seq_t'(rd_burst.valid);
    end
  end

  // Due cycle of every tag, RD_LATENCY after its command is on the port
  typedef logic [7:0] cycle_t;

  cycle_t cycle_q;
  cycle_t due_q[2**SeqW];
  cycle_t head_due;
  cycle_t head_age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + cycle_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_push) begin
      due_q[push_seq_q] <= cycle_q + cycle_t'(1) + cycle_t'(rd_latency_i);
    end
  end

  assign head_due = due_q[pop_seq_q];
  assign head_age = cycle_q - head_due;

  // Bursts on the PHY port. A burst takes four phase slots from its first
  // beat, so one starting on phase p runs over p phases of the next cycle.
  logic [1:0]           burst_tail_q;
  logic [NumPhases-1:0] tail_phases;
  logic [NumPhases-1:0] open_valid;
  logic                 first_beat;
  logic [1:0]           first_phase;
  logic                 first_whole;
  logic                 tail_whole;

  always_comb begin
    for (int unsigned p = 0; p < NumPhases; p++) begin
      tail_phases[p] = 2'(p) < burst_tail_q;
    end
    open_valid  = dfi_rddata_valid_i & ~tail_phases;
    first_beat  = |open_valid;
    first_phase = '0;
    for (int p = NumPhases - 1; p >= 0; p--) begin
      if (open_valid[p]) begin
        first_phase = 2'(p);
      end
    end
    first_whole = 1'b1;
    for (int unsigned p = 0; p < NumPhases; p++) begin
      if (2'(p) >= first_phase && !dfi_rddata_valid_i[p]) begin
        first_whole = 1'b0;
      end
    end
    tail_whole = (dfi_rddata_valid_i & tail_phases) == tail_phases;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_tail_q <= '0;
    end else begin
      burst_tail_q <= first_beat ? first_phase : '0;
    end
  end

  // Tracked read: one read chosen freely, the first beats that land in its
  // window [due, due + RD_SLACK] and the data of the first of them. Ages
  // count cycles from the push, so the window opens at age RD_LATENCY + 1.
  typedef logic [7:0] age_t;

  logic       track_push;
  logic       track_armed_q;
  logic       track_done_q;
  logic       track_okay_q;
  seq_t       track_seq_q;
  age_t       track_age_q;
  age_t       track_open;
  age_t       track_close;
  logic       track_in_window;
  logic       track_catch;
  logic       track_second;
  logic       track_answer;
  logic [1:0] track_beats_q;
  logic [1:0] track_tail_q;
  logic       track_whole_q;
  age_t       track_first_q;
  age_t       track_ready_q;
  logic       track_resync_q;
  logic       track_resync;
  dfi_data_t  track_data_q;

  assign track_push      = rd_push && track_i && !track_armed_q;
  assign track_open      = age_t'(rd_latency_i) + age_t'(1);
  assign track_close     = track_open + age_t'(rd_slack_i);
  assign track_in_window = track_armed_q && track_age_q >= track_open &&
                           track_age_q <= track_close;
  assign track_catch     = track_in_window && first_beat && track_beats_q == '0;
  assign track_second    = track_in_window && first_beat && track_beats_q == 2'd1;
  assign track_answer    = track_armed_q && !track_done_q && rd_burst.valid &&
                           seq_t'(rd_burst.tag.stamp) == track_seq_q;
  assign track_resync    = track_resync_q || resync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_armed_q  <= 1'b0;
      track_done_q   <= 1'b0;
      track_okay_q   <= 1'b0;
      track_seq_q    <= '0;
      track_age_q    <= '0;
      track_beats_q  <= '0;
      track_tail_q   <= '0;
      track_whole_q  <= 1'b0;
      track_first_q  <= '0;
      track_ready_q  <= '0;
      track_resync_q <= 1'b0;
    end else begin
      if (track_push) begin
        track_armed_q <= 1'b1;
        track_seq_q   <= push_seq_q;
        track_age_q   <= age_t'(1);
      end else if (track_armed_q && track_age_q != '1) begin
        track_age_q <= track_age_q + age_t'(1);
      end
      if (track_answer) begin
        track_done_q <= 1'b1;
        track_okay_q <= !rd_burst.timeout;
      end
      if (track_armed_q && resync) begin
        track_resync_q <= 1'b1;
      end
      if (track_in_window && first_beat && track_beats_q != 2'd2) begin
        track_beats_q <= track_beats_q + 2'd1;
      end

      // The answer is due once the window has closed and the burst is whole
      track_tail_q <= '0;
      if (track_catch) begin
        track_tail_q  <= first_phase;
        track_whole_q <= first_whole;
        track_first_q <= track_age_q;
        track_ready_q <= age_t'(1) + ((first_phase != '0 && track_age_q == track_close) ?
                                      track_close + age_t'(1) : track_close);
      end
      if (track_tail_q != '0 && !tail_whole) begin
        track_whole_q <= 1'b0;
      end
    end
  end

  // Realigned data: the phases from the first beat on, then the tail
  always_ff @(posedge clk_i) begin
    if (track_catch) begin
      for (int unsigned j = 0; j < NumPhases; j++) begin
        if (j + 32'(first_phase) < NumPhases) begin
          track_data_q[j] <= dfi_rddata_i[j+32'(first_phase)];
        end
      end
    end
    for (int unsigned j = 0; j < NumPhases; j++) begin
      if (track_tail_q != '0 && j + 32'(track_tail_q) >= NumPhases) begin
        track_data_q[j] <= dfi_rddata_i[j+32'(track_tail_q)-NumPhases];
      end
    end
  end

  // Properties
`ifndef READ_WINDOW
  logic [4:0] pending;
  seq_t       carry_seq;

  assign pending   = 5'(u_dut.tail_busy) + 5'(u_dut.held_q) + 5'(rd_burst.valid);
  assign carry_seq = answer_seq_q + seq_t'(rd_burst.valid);

  always_comb begin
    if (rst_ni) begin
      // The tag queue never overflows
      assert (u_dut.count_q <= InflightCntW'(InflightDepth));
      assert (inflight_full == (u_dut.count_q == InflightCntW'(InflightDepth)));
      assert (!(u_dut.pop && u_dut.count_q == '0));

      // A burst pairs with the head only inside the head's window
      if (u_dut.pair) begin
        assert (head_age <= cycle_t'(rd_slack_i));
      end

      // Invariants tying the queue to the counts, for the induction
      assert (push_seq_q == pop_seq_q + seq_t'(u_dut.count_q));
      assert (u_dut.wr_ptr_q == u_dut.rd_ptr_q + 5'(u_dut.count_q));
      assert (u_dut.cycle_q == cycle_q);
      assert (u_dut.carry_cnt_q < 3'(NumPhases));
      assert (u_dut.window_left_q <= rd_slack_i);
      if (u_dut.held_q) begin
        assert (u_dut.window_left_q != '0);
      end
      for (int unsigned k = 0; k < InflightDepth; k++) begin
        if (InflightCntW'(k) < u_dut.count_q) begin
          assert (seq_t'(u_dut.inflight_q[5'(u_dut.rd_ptr_q + 5'(k))].tag.stamp) ==
                  pop_seq_q + seq_t'(k));
          assert (u_dut.inflight_q[5'(u_dut.rd_ptr_q + 5'(k))].due ==
                  due_q[seq_t'(pop_seq_q + seq_t'(k))]);
        end
      end

      // Every answer is the oldest tag not yet answered. Above RD_SLACK 0 a
      // held answer could meet a drain only if the head's window ended while
      // it is held, and ruling that out needs the dues of every tag in order,
      // which did not finish by induction. The window task checks the order
      // at RD_SLACK 1 to 3 to its depth.
      if (rd_slack_i == '0) begin
        assert (pop_seq_q == answer_seq_q + seq_t'(pending));
        if (rd_burst.valid) begin
          assert (seq_t'(rd_burst.tag.stamp) == answer_seq_q);
          assert (push_seq_q != answer_seq_q);
        end
        if (u_dut.tail_busy) begin
          assert (seq_t'(u_dut.carry_tag_q.stamp) == carry_seq);
          assert (!u_dut.resync_q);
        end
      end
    end
  end
`endif

`ifdef READ_WINDOW
  // Read data against the tracked read's window
  always_comb begin
    if (rst_ni) begin
      // Every answer is the oldest tag not yet answered
      if (rd_burst.valid) begin
        assert (seq_t'(rd_burst.tag.stamp) == answer_seq_q);
        assert (push_seq_q != answer_seq_q);
      end

      // Data only for exactly one first beat, that burst's own data, and only
      // once the window has closed and the burst is whole
      if (track_answer && !rd_burst.timeout) begin
        assert (track_beats_q == 2'd1);
        assert (track_whole_q);
        assert (BurstW'(rd_burst.beats) == BurstW'(track_data_q));
        assert (track_age_q > track_close);
        assert (track_age_q == track_ready_q);
      end

      // No further first beat in the window of a read answered with data
      if (track_okay_q && track_in_window) begin
        assert (!first_beat);
      end

      // A time-out answer comes only from a resynchronization
      if (track_answer && rd_burst.timeout) begin
        assert (track_resync);
      end

      // A single whole burst with no resynchronization is answered on time
      if (track_armed_q && track_beats_q == 2'd1 && track_whole_q && !track_resync &&
          track_age_q == track_ready_q) begin
        assert (track_answer && !rd_burst.timeout);
      end
    end
  end

  // A second first beat in the window is a spurious burst and starts a
  // resynchronization in the next cycle
  logic second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else begin
      second_q <= track_second && !track_resync;
    end
  end

  always_comb begin
    if (rst_ni && second_q) begin
      assert (ev_rd_spurious && resync);
    end
  end
`endif

  // Reachability
  logic resync_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_seen_q <= 1'b0;
    end else if (resync) begin
      resync_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (inflight_full);
      cover (inflight_full && u_dut.pop);
      cover (u_dut.lost);
      cover (u_dut.spurious);
      cover (u_dut.pair && u_dut.tail_busy);
      cover (u_dut.pair && rd_slack_i != '0 && head_age == cycle_t'(rd_slack_i));
      cover (rd_burst.valid && rd_burst.timeout);
      cover (resync_seen_q && !resync && rd_push);
`ifdef READ_WINDOW
      cover (track_answer && !rd_burst.timeout && rd_slack_i == 3'd3 &&
             track_ready_q == track_close + age_t'(2));
      cover (track_answer && !rd_burst.timeout && rd_slack_i == 3'd3 &&
             track_first_q == track_open);
      cover (track_answer && rd_burst.timeout && track_beats_q == 2'd2);
      cover (second_q);
`endif
    end
  end

endmodule
