// Command engine: port ownership, queue order, release gate and freeze

module cpt_dce_rel_fv
  import cpt_pkg::*;
  import cpt_dce_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input dce_cfg_t                 cfg_i,
  input dce_req_t                 seq_req_i,
  input dce_req_t                 edge_req_i,
  input logic                     edge_owner_i,
  input win_req_t                 win_req_i,
  input logic                     dfi_phymstr_ack_i,
  input logic                     dfi_phyupd_ack_i,
  input dfi_cmd_t [NumPhases-1:0] mc_cmd_i,
  input logic                     bursts_busy_i,
  input err_t                     err_i,
  input logic                     wr_i,
  input logic                     commit_i
);

  // Largest timing value, group length and capture delay the proof allows.
  // The bounded progress check runs at the smallest timings, so that its
  // depth reaches a full refresh debt behind a release.
`ifdef PROGRESS
  localparam int unsigned TimeMax = 1;
  localparam int unsigned SettleMax = 4;
`else
  localparam int unsigned TimeMax = 3;
  localparam int unsigned SettleMax = 8;
`endif
  localparam int unsigned GroupMax = 2;
  localparam int unsigned CaptureMax = 3;
  localparam int unsigned RefiMin = 48;

  logic                     seq_ready;
  logic                     edge_ready;
  win_done_t                win_done;
  logic                     phymstr_req;
  logic [1:0]               phymstr_type;
  logic                     phymstr_state_sel;
  logic                     phymstr_cs_state;
  logic                     phyupd_req;
  logic [1:0]               phyupd_type;
  dfi_cmd_t [NumPhases-1:0] phy_cmd;
  desc_t                    desc;
  logic                     wr_data_req;
  logic                     wl_pulse;
  logic                     set_change;
  logic                     dirty;
  logic                     issue_pending;
  logic                     set_ok;
  logic                     set_frozen;
  win_kind_e                win_kind;
  logic                     win_idle;
  logic                     ref_owed_evt;
  logic                     dfi_err;
  logic                     ref_err;
  logic                     win_err;
  logic                     skip;
  win_kind_e                skip_kind;
  logic                     win_len_valid;
  logic [15:0]              win_len;
  ureg_rsp_t                ureg_rsp;

  cpt_dce u_dut (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cfg_i                  (cfg_i),
    .seq_req_i              (seq_req_i),
    .seq_ready_o            (seq_ready),
    .edge_req_i             (edge_req_i),
    .edge_ready_o           (edge_ready),
    .edge_owner_i           (edge_owner_i),
    .win_req_i              (win_req_i),
    .win_done_o             (win_done),
    .dfi_phymstr_req_o      (phymstr_req),
    .dfi_phymstr_ack_i      (dfi_phymstr_ack_i),
    .dfi_phymstr_type_o     (phymstr_type),
    .dfi_phymstr_state_sel_o(phymstr_state_sel),
    .dfi_phymstr_cs_state_o (phymstr_cs_state),
    .dfi_phyupd_req_o       (phyupd_req),
    .dfi_phyupd_ack_i       (dfi_phyupd_ack_i),
    .dfi_phyupd_type_o      (phyupd_type),
    .mc_cmd_i               (mc_cmd_i),
    .phy_cmd_o              (phy_cmd),
    .desc_o                 (desc),
    .wr_data_req_o          (wr_data_req),
    .wl_pulse_o             (wl_pulse),
    .set_change_i           (set_change),
    .dirty_i                (dirty),
    .bursts_busy_i          (bursts_busy_i),
    .issue_pending_o        (issue_pending),
    .err_i                  (err_i),
    .set_ok_o               (set_ok),
    .set_frozen_o           (set_frozen),
    .win_kind_o             (win_kind),
    .win_idle_o             (win_idle),
    .ref_owed_evt_o         (ref_owed_evt),
    .dfi_err_o              (dfi_err),
    .ref_err_o              (ref_err),
    .win_err_o              (win_err),
    .skip_o                 (skip),
    .skip_kind_o            (skip_kind),
    .win_len_valid_o        (win_len_valid),
    .win_len_o              (win_len),
    .ureg_req_i             ('0),
    .ureg_rsp_o             (ureg_rsp)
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

  logic live;
  assign live = rst_ni && !init_q;

  // ---------------------------------------------------------------------------
  // Configuration: small timings, refresh interval well above them
  // ---------------------------------------------------------------------------

  dce_cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (cfg_i == cfg_q);
    end
    assume (cfg_i.t_rcd <= TimeMax && cfg_i.t_rp <= TimeMax && cfg_i.t_ras <= TimeMax);
    assume (cfg_i.t_rfc <= TimeMax && cfg_i.t_refi >= RefiMin);
    assume (cfg_i.t_ccd_s <= TimeMax && cfg_i.t_ccd_l <= TimeMax);
    assume (cfg_i.t_wtr_s <= TimeMax && cfg_i.t_wtr_l <= TimeMax && cfg_i.t_rtw <= TimeMax);
    assume (cfg_i.t_rtp <= TimeMax && cfg_i.t_wr <= TimeMax && cfg_i.t_mod <= TimeMax);
    assume (cfg_i.t_mrd <= TimeMax && cfg_i.t_wlmrd <= TimeMax && cfg_i.t_wlo <= TimeMax);
    assume (cfg_i.settle <= 4'(SettleMax));
  end

  // ---------------------------------------------------------------------------
  // Requesters: short groups, the edge unit never releases, one error pulse
  // ---------------------------------------------------------------------------

  err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_i;
    end
  end

  always_comb begin
    if (seq_req_i.op inside {DceGrpRd, DceGrpWr, DceGrpMpr, DceGrpLvl}) begin
      assume (seq_req_i.arg <= 18'(GroupMax));
    end
    if (edge_req_i.op inside {DceGrpRd, DceGrpWr, DceGrpMpr, DceGrpLvl}) begin
      assume (edge_req_i.arg <= 18'(GroupMax));
    end
    assume (edge_req_i.op != DceRelease);
    if (win_req_i.valid) begin
      assume (win_req_i.kind != WinNone);
    end
    if (live) begin
      assume (!(err_i.valid && err_q.valid));
    end
  end

  // ---------------------------------------------------------------------------
  // Controller: an ack rises only on a request and stays up while it does
  // ---------------------------------------------------------------------------

  logic phymstr_req_q;
  logic phymstr_ack_q;
  logic phyupd_req_q;
  logic phyupd_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phymstr_req_q <= 1'b0;
      phymstr_ack_q <= 1'b0;
      phyupd_req_q <= 1'b0;
      phyupd_ack_q <= 1'b0;
    end else begin
      phymstr_req_q <= phymstr_req;
      phymstr_ack_q <= dfi_phymstr_ack_i;
      phyupd_req_q <= phyupd_req;
      phyupd_ack_q <= dfi_phyupd_ack_i;
    end
  end

  always_comb begin
    if (!live) begin
      assume (!dfi_phymstr_ack_i && !dfi_phyupd_ack_i);
    end else begin
      if (dfi_phymstr_ack_i && !phymstr_ack_q) begin
        assume (phymstr_req_q);
      end
      if (phymstr_ack_q && phymstr_req_q) begin
        assume (dfi_phymstr_ack_i);
      end
      if (dfi_phyupd_ack_i && !phyupd_ack_q) begin
        assume (phyupd_req_q);
      end
      if (phyupd_ack_q && phyupd_req_q) begin
        assume (dfi_phyupd_ack_i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context guard and captures, as the other units behave
  // ---------------------------------------------------------------------------

  // A write lands when the window is open and not frozen, and shows as a code
  // change in the next cycle. The restore after an error changes the codes
  // that differ from the committed ones.
  logic landed_q;
  logic restore_q;
  logic dirty_q;
  logic [2:0] since_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= 1'b0;
      restore_q <= 1'b0;
      dirty_q <= 1'b0;
      since_desc_q <= '1;
    end else begin
      landed_q <= wr_i && set_ok && !set_frozen && !err_i.valid;
      restore_q <= err_i.valid && dirty_q;
      if (err_i.valid) begin
        dirty_q <= 1'b0;
      end else if (wr_i && set_ok && !set_frozen) begin
        dirty_q <= 1'b1;
      end else if (commit_i) begin
        dirty_q <= 1'b0;
      end
      if (desc.valid) begin
        since_desc_q <= '0;
      end else if (since_desc_q != '1) begin
        since_desc_q <= since_desc_q + 1'b1;
      end
    end
  end

  assign set_change = landed_q || restore_q;
  assign dirty = dirty_q;

  // A capture arrives within CaptureMax cycles of its command
  always_comb begin
    if (bursts_busy_i) begin
      assume (since_desc_q <= 3'(CaptureMax));
    end
  end

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------

  typedef struct packed {
    dce_op_e     op;
    logic [2:0]  mr;
    logic [3:0]  bank;
    logic [17:0] arg;
  } entry_t;

  entry_t [QueueDepth-1:0] model_q;
  logic   [QueuePtrW-1:0]  model_rd_q;
  logic   [QueuePtrW-1:0]  model_wr_q;
  logic   [QueueCntW-1:0]  count_q;
  logic   [QueueCntW-1:0]  releases_q;
  logic                    push;
  logic                    pop;
  dce_req_t                req;
  entry_t                  model_head;
  logic                    release_win;

  assign req = edge_owner_i ? edge_req_i : seq_req_i;
  assign push = u_dut.push && !err_i.valid;
  assign pop = u_dut.pop && !err_i.valid && (count_q != '0);
  assign model_head = model_q[model_rd_q];
  assign release_win = u_dut.release_win;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_rd_q <= '0;
      model_wr_q <= '0;
      count_q <= '0;
      releases_q <= '0;
    end else if (err_i.valid) begin
      model_rd_q <= '0;
      model_wr_q <= '0;
      count_q <= '0;
      releases_q <= '0;
    end else begin
      model_rd_q <= model_rd_q + QueuePtrW'(pop);
      model_wr_q <= model_wr_q + QueuePtrW'(push);
      count_q <= count_q + QueueCntW'(push) - QueueCntW'(pop);
      releases_q <= releases_q + QueueCntW'(push && (req.op == DceRelease)) -
                    QueueCntW'(pop && (model_head.op == DceRelease));
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      model_q[model_wr_q] <= '{op: req.op, mr: req.mr, bank: req.bank, arg: req.arg};
    end
  end

  // ---------------------------------------------------------------------------
  // Code age and release progress
  // ---------------------------------------------------------------------------

  // Cycles since the last code change, that one included
  logic [3:0] age_q;
  logic       release_q;
  logic       granted_q;
  logic [1:0] refs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '1;
      release_q <= 1'b0;
      granted_q <= 1'b0;
      refs_q <= '0;
    end else begin
      if (set_change) begin
        age_q <= 4'd1;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      release_q <= release_win;
      granted_q <= set_ok;
      if (u_dut.grant) begin
        refs_q <= '0;
      end else if (u_dut.ref_done && (refs_q != '1)) begin
        refs_q <= refs_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic engine_cmd;

  always_comb begin
    engine_cmd = 1'b0;
    for (int unsigned p = 0; p < NumPhases; p++) begin
      engine_cmd |= !u_dut.eng_cmd[p].cs_n;
    end
  end

  always_comb begin
    if (live) begin
      // Exclusive ownership of the PHY-side command port
      if (!u_dut.own) begin
        assert (phy_cmd == mc_cmd_i);
        assert (!wl_pulse && !desc.valid && !wr_data_req);
      end else begin
        assert (phy_cmd == u_dut.eng_cmd);
        assert (phymstr_req && dfi_phymstr_ack_i && !phyupd_req);
      end
      if (engine_cmd || u_dut.eng_cmd_valid) begin
        assert (u_dut.own);
      end

      // The queue keeps order, loses and duplicates nothing
      assert (u_dut.u_queue.count_q == count_q);
      assert (u_dut.u_queue.rd_ptr_q == model_rd_q);
      assert (u_dut.u_queue.wr_ptr_q == model_wr_q);
      assert (count_q <= QueueCntW'(QueueDepth));
      assert (QueuePtrW'(model_wr_q - model_rd_q) == count_q[QueuePtrW-1:0]);
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (QueueCntW'(QueuePtrW'(QueuePtrW'(i) - model_rd_q)) < count_q) begin
          assert (u_dut.u_queue.entry_q[i] == {1'b1, model_q[i]});
        end
      end

      // The release goes out behind every queued command and owed refresh,
      // with the bus idle, the codes committed and SETTLE of stable codes
      if (release_win) begin
        assert (count_q != '0 && model_head.op == DceRelease);
        assert (u_dut.owed == '0 && !u_dut.hold && !u_dut.any_open);
        assert (!u_dut.u_issue.s1_q.valid && !u_dut.eng_cmd_valid);
        assert (!bursts_busy_i && !dirty && !err_i.valid);
        assert (!set_change && (5'(age_q) + 5'd1 >= 5'(cfg_i.settle)));
      end

      // Settings frozen while a release is queued, and no code change at the
      // release or outside a granted window
      assert (u_dut.releases_q == releases_q);
      if (releases_q != '0 || (push && (req.op == DceRelease))) begin
        assert (set_frozen);
      end
      if (release_q) begin
        assert (!set_change);
      end
      if (set_change) begin
        assert (set_ok && granted_q);
      end
    end
  end

  // Invariants for the induction
  logic [3:0] settle_wait;
  logic [2:0] queued_releases;

  assign settle_wait = (cfg_i.settle > 4'(IssueDelay)) ? cfg_i.settle - 4'(IssueDelay) : '0;

  function automatic logic [QueuePtrW-1:0] position(int unsigned index);
    return QueuePtrW'(QueuePtrW'(index) - model_rd_q);
  endfunction

  function automatic logic occupied(int unsigned index);
    return QueueCntW'(position(index)) < count_q;
  endfunction

  always_comb begin
    queued_releases = '0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (occupied(i) && (model_q[i].op == DceRelease)) begin
        queued_releases = queued_releases + 1'b1;
      end
    end
  end

  always_comb begin
    if (live) begin
      // Window unit
      assert (u_dut.u_win.state_q != 2'd3);
      if (u_dut.own) begin
        assert (u_dut.u_win.state_q == WinStGranted && u_dut.u_win.kind_q != WinUpdate);
      end
      if (u_dut.u_win.state_q == WinStGranted) begin
        assert (u_dut.u_win.req_q);
        if (u_dut.u_win.kind_q == WinUpdate) begin
          assert (phyupd_req_q && phyupd_ack_q && !u_dut.own);
        end else begin
          assert (phymstr_req_q && phymstr_ack_q && u_dut.own);
        end
      end
      assert (set_ok == (u_dut.u_win.state_q == WinStGranted));

      // Issue pipeline
      if (u_dut.u_issue.s1_q.valid || u_dut.eng_cmd_valid) begin
        assert (u_dut.own);
      end
      if (engine_cmd || u_dut.u_issue.wl_pulse_q || u_dut.u_issue.desc_q.valid) begin
        assert (u_dut.eng_cmd_valid);
      end
      if (u_dut.u_issue.wr_req_q) begin
        assert (u_dut.u_issue.s1_q.valid && u_dut.u_issue.s1_q.cmd == CmdWr);
      end
      if (u_dut.u_issue.grp_busy_q) begin
        assert (count_q != '0);
        assert (model_head.op inside {DceGrpRd, DceGrpWr, DceGrpMpr, DceGrpLvl});
        assert (u_dut.u_issue.grp_left_q != '0);
        assert (u_dut.u_issue.grp_left_q < model_head.arg[BurstCntW-1:0]);
      end

      // Refresh debt only on an owned bus, codes dirty only in a window
      if (u_dut.owed != '0) begin
        assert (u_dut.own);
      end
      if (dirty_q) begin
        assert (set_ok);
      end

      // DRAM commands are queued only on an owned bus, ahead of any release
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (occupied(i) && is_dram_op(model_q[i].op)) begin
          assert (u_dut.own);
          for (int unsigned j = 0; j < QueueDepth; j++) begin
            if (occupied(j) && (position(j) < position(i))) begin
              assert (model_q[j].op != DceRelease);
            end
          end
        end
      end

      // Queued releases, settle timer against the code age
      assert (queued_releases == releases_q);
      if (age_q == '1) begin
        assert (u_dut.u_timing.u_settle.count_q == '0);
      end else begin
        assert (u_dut.u_timing.u_settle.count_q ==
                ((age_q < settle_wait) ? settle_wait - age_q : 4'd0));
      end
      assert (age_q != '0);
      if (u_dut.u_issue.window_end_q) begin
        assert (5'(age_q) >= 5'(settle_wait) + 5'd1);
      end
    end
  end

`ifdef PROGRESS
  // Release progress. We count the cycles in which a release stands at the
  // head of a granted window with the codes committed. Every other release
  // condition is the engine's own work: the hold is cleared in one cycle,
  // at most nine refreshes are owed (eight and one more interval), each
  // needs a PREA or REF slot and its timings, and the timings, SETTLE and
  // the captures of the last bursts run out after that.
  localparam int unsigned ProgressBound = 1 + 2 + 9 * (TimeMax + 1) + 2 * (TimeMax + 1) +
                                          SettleMax + CaptureMax + 4;

  logic [6:0] wait_q;
  logic       at_head;

  assign at_head = (count_q != '0) && (model_head.op == DceRelease) && set_ok && !dirty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (err_i.valid || release_win || (count_q == '0) ||
                 (model_head.op != DceRelease)) begin
      wait_q <= '0;
    end else if (at_head && (wait_q != '1)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (live) begin
      assert (wait_q <= 7'(ProgressBound));
    end
  end
`endif

  // Reachability
  always_comb begin
    if (live) begin
      cover (release_win && u_dut.win_kind == WinTraining &&
             (5'(age_q) + 5'd1 == 5'(cfg_i.settle)) && (cfg_i.settle > 4'd2));
      cover (release_win && (cfg_i.t_rfc > 10'd1) && (refs_q > 2'd1));
      cover (wr_i && set_ok && set_frozen && count_q == 3'd2);
      cover (release_win && u_dut.win_kind == WinUpdate);
    end
  end

endmodule
