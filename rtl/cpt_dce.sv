// DRAM command engine.
// Requests from the sequencer or the edge unit pass a window check into a
// four-entry queue, and the issue stage turns them into DDR4 commands under the
// timing counters, the bank state and the refresh schedule. The window unit runs
// the DFI handshakes, and while the block owns the bus the PHY-side command port
// carries the engine's registered commands instead of the controller's. The
// settings freeze from the push of a release until the window ends, so the
// release gate's SETTLE count always covers the last code change.

`include "cpt_assert.svh"

module cpt_dce
  import cpt_pkg::*;
  import cpt_dce_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input dce_cfg_t cfg_i,

    input  dce_req_t seq_req_i,
    output logic     seq_ready_o,
    input  dce_req_t edge_req_i,
    output logic     edge_ready_o,
    input  logic     edge_owner_i,

    input  win_req_t  win_req_i,
    output win_done_t win_done_o,

    output logic       dfi_phymstr_req_o,
    input  logic       dfi_phymstr_ack_i,
    output logic [1:0] dfi_phymstr_type_o,
    output logic       dfi_phymstr_state_sel_o,
    output logic       dfi_phymstr_cs_state_o,
    output logic       dfi_phyupd_req_o,
    input  logic       dfi_phyupd_ack_i,
    output logic [1:0] dfi_phyupd_type_o,

    input  dfi_cmd_t [NumPhases-1:0] mc_cmd_i,
    output dfi_cmd_t [NumPhases-1:0] phy_cmd_o,

    output desc_t desc_o,
    output logic  wr_data_req_o,
    output logic  wl_pulse_o,

    input  logic set_change_i,
    input  logic dirty_i,
    input  logic bursts_busy_i,
    output logic issue_pending_o,
    input  err_t err_i,

    output logic             set_ok_o,
    output logic             set_frozen_o,
    output win_kind_e        win_kind_o,
    output logic             win_idle_o,
    output logic             ref_owed_evt_o,
    output logic             dfi_err_o,
    output logic             ref_err_o,
    output logic             win_err_o,
    output logic             skip_o,
    output win_kind_e        skip_kind_o,
    output logic             win_len_valid_o,
    output logic      [15:0] win_len_o,

    input  ureg_req_t ureg_req_i,
    output ureg_rsp_t ureg_rsp_o
);

  // Window
  logic                      own;
  logic                      granted;
  logic                      grant;
  logic                      release_win;
  logic                      req_err;
  win_kind_e                 win_kind;

  // Queue
  logic                      alive_q;
  dce_req_t                  req;
  logic                      accept;
  logic                      drop;
  logic                      push;
  logic                      full;
  logic                      pop;
  dce_req_t                  head;
  logic      [QueueCntW-1:0] releases_q;
  logic                      release_queued;
  logic                      release_coming_q;
  logic                      release_push;
  logic                      release_pop;

  // Issue, banks, timing, refresh
  dce_slot_t                 issue;
  logic                      issue_train_row;
  dce_gate_t                 gate;
  logic      [ NumBanks-1:0] bank_open;
  logic      [ NumBanks-1:0] bank_train_row;
  logic                      any_open;
  logic                      hold;
  logic      [    OwedW-1:0] owed;
  logic                      hold_set;
  logic                      hold_clr;
  logic                      ref_req;
  logic                      ref_done;
  dfi_cmd_t  [NumPhases-1:0] eng_cmd;
  logic                      eng_cmd_valid;
  logic                      ref_done_q;
  logic      [          7:0] refreshes_q;

  // ---------------------------------------------------------------------------
  // Windows and ownership
  // ---------------------------------------------------------------------------

  cpt_dce_win u_win (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .win_req_i              (win_req_i),
      .win_done_o             (win_done_o),
      .err_i                  (err_i.valid),
      .release_i              (release_win),
      .release_pending_i      (release_coming_q),
      .dfi_phymstr_req_o      (dfi_phymstr_req_o),
      .dfi_phymstr_ack_i      (dfi_phymstr_ack_i),
      .dfi_phymstr_type_o     (dfi_phymstr_type_o),
      .dfi_phymstr_state_sel_o(dfi_phymstr_state_sel_o),
      .dfi_phymstr_cs_state_o (dfi_phymstr_cs_state_o),
      .dfi_phyupd_req_o       (dfi_phyupd_req_o),
      .dfi_phyupd_ack_i       (dfi_phyupd_ack_i),
      .dfi_phyupd_type_o      (dfi_phyupd_type_o),
      .mc_cmd_i               (mc_cmd_i),
      .own_o                  (own),
      .granted_o              (granted),
      .grant_o                (grant),
      .win_kind_o             (win_kind),
      .win_idle_o             (win_idle_o),
      .dfi_err_o              (dfi_err_o),
      .req_err_o              (req_err),
      .skip_o                 (skip_o),
      .skip_kind_o            (skip_kind_o),
      .win_len_valid_o        (win_len_valid_o),
      .win_len_o              (win_len_o)
  );

  assign set_ok_o   = granted;
  assign win_kind_o = win_kind;

  // One mux level with a flop select; the controller's commands pass untouched
  assign phy_cmd_o  = own ? eng_cmd : mc_cmd_i;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // No request is taken in the first cycle of reset release or earlier
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign req = edge_owner_i ? edge_req_i : seq_req_i;
  assign seq_ready_o = alive_q && !full && !edge_owner_i;
  assign edge_ready_o = alive_q && !full && edge_owner_i;
  assign accept = req.valid && alive_q && !full;

  // A DRAM command needs a PHY-master window that no queued release will end
  assign drop = is_dram_op(req.op) && !(own && !release_queued);
  assign push = accept && !drop;
  assign release_push = push && (req.op == DceRelease);
  assign release_pop = pop && (head.op == DceRelease);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      releases_q <= '0;
      release_coming_q <= 1'b0;
    end else begin
      // From the release's push until the window ends
      if (err_i.valid || release_win) begin
        release_coming_q <= 1'b0;
      end else if (release_push) begin
        release_coming_q <= 1'b1;
      end

      // Releases in the queue
      if (err_i.valid) begin
        releases_q <= '0;
      end else begin
        releases_q <= releases_q + QueueCntW'(release_push) - QueueCntW'(release_pop);
      end
    end
  end

  assign release_queued = (releases_q != '0);
  // A dropped command is reported in its accept cycle, while it is still in
  // the sequencer's execute stage, so the checker logs its own PC
  assign win_err_o = (accept && drop) || req_err;

  // A setting write that lands after the release is queued would reach the
  // controller without its SETTLE, because the release may go out in the same
  // cycle. So from the push cycle until the release pops the guard refuses the
  // sequencer's writes (a WINDOW error) and holds the edge unit's. An error
  // drops the release; its restore loads the settle timer like any code
  // change, and the recovery queues a new release.
  assign set_frozen_o = release_queued || release_push;

  cpt_dce_queue u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (req),
      .full_o (full),
      .pop_i  (pop),
      .head_o (head),
      .flush_i(err_i.valid)
  );

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  cpt_dce_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .own_i            (own),
      .granted_i        (granted),
      .head_i           (head),
      .pop_o            (pop),
      .gate_i           (gate),
      .open_i           (bank_open),
      .train_row_i      (bank_train_row),
      .any_open_i       (any_open),
      .hold_i           (hold),
      .owed_i           (owed != '0),
      .bursts_busy_i    (bursts_busy_i),
      .dirty_i          (dirty_i),
      .err_i            (err_i.valid),
      .issue_o          (issue),
      .issue_train_row_o(issue_train_row),
      .hold_set_o       (hold_set),
      .hold_clr_o       (hold_clr),
      .ref_req_o        (ref_req),
      .ref_done_o       (ref_done),
      .release_o        (release_win),
      .cmd_o            (eng_cmd),
      .cmd_valid_o      (eng_cmd_valid),
      .desc_o           (desc_o),
      .wr_data_req_o    (wr_data_req_o),
      .wl_pulse_o       (wl_pulse_o),
      .pending_o        (issue_pending_o)
  );

  cpt_dce_timing u_timing (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .issue_i     (issue.valid),
      .issue_cmd_i (issue.cmd),
      .issue_bg_i  (issue.bank[3:2]),
      .grant_i     (grant),
      .set_change_i(set_change_i),
      .gate_o      (gate)
  );

  cpt_dce_banks u_banks (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .issue_i          (issue.valid),
      .issue_cmd_i      (issue.cmd),
      .issue_bank_i     (issue.bank),
      .issue_train_row_i(issue_train_row),
      .grant_i          (grant),
      .open_o           (bank_open),
      .train_row_o      (bank_train_row),
      .any_open_o       (any_open)
  );

  cpt_dce_refresh u_refresh (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .own_i           (own),
      .grant_i         (grant),
      .grant_training_i(win_kind == WinTraining),
      .release_i       (release_win),
      .hold_set_i      (hold_set),
      .hold_clr_i      (hold_clr),
      .ref_req_i       (ref_req),
      .ref_done_i      (ref_done),
      .hold_o          (hold),
      .owed_o          (owed),
      .owed_evt_o      (ref_owed_evt_o),
      .ref_err_o       (ref_err_o)
  );

  // ---------------------------------------------------------------------------
  // Unit registers
  // ---------------------------------------------------------------------------

  // Refreshes issued, wrapping. The count lags ref_done by a cycle, which keeps
  // it off the issue decision's path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_done_q  <= 1'b0;
      refreshes_q <= '0;
    end else begin
      ref_done_q <= ref_done;
      if (ref_done_q) begin
        refreshes_q <= refreshes_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ureg_rsp_o <= '0;
    end else begin
      ureg_rsp_o <= '0;
      if (ureg_req_i.valid && !ureg_req_i.write && (ureg_req_i.addr.space == SpaceDce)) begin
        ureg_rsp_o.valid <= 1'b1;
        case (ureg_req_i.addr.index)
          DceIdxOwed:      ureg_rsp_o.rdata <= 32'(owed);
          DceIdxWinKind:   ureg_rsp_o.rdata <= 32'(win_kind);
          DceIdxHold:      ureg_rsp_o.rdata <= 32'(hold);
          DceIdxRefreshes: ureg_rsp_o.rdata <= 32'(refreshes_q);
          default:         ureg_rsp_o.rdata <= '0;
        endcase
      end
    end
  end

  // Configuration fields used by other units
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.capture_timeout, cfg_i.train_bank, ureg_req_i.wdata, err_i.cls,
                       issue.addr, issue.desc};

  `CPT_ASSERT(ReadyOneRequester, !(seq_ready_o && edge_ready_o))
  `CPT_ASSERT(MuxFollowsOwnership, !own |-> (phy_cmd_o == mc_cmd_i))
  `CPT_ASSERT(MuxEngineWhenOwned, own |-> (phy_cmd_o == eng_cmd))
  `CPT_ASSERT(EngineOnlyOwned, eng_cmd_valid |-> own)
  `CPT_ASSERT(NoPushWhenFull, push |-> !full)
  `CPT_ASSERT(ReleaseCountBound, releases_q <= QueueCntW'(QueueDepth))
  `CPT_ASSERT(FrozenWhileQueued, release_queued |-> set_frozen_o)
  `CPT_ASSERT(ReleaseAtHeadOnly, release_win |-> release_pop && release_queued)
  `CPT_ASSERT(ReleaseBehindQueue,
              release_win |-> (owed == '0) && !hold && !any_open && !bursts_busy_i && !dirty_i)
  `CPT_ASSERT(NoChangeAtRelease, release_win |=> !set_change_i)
  `CPT_ASSERT(NoChangeOutsideWindow, set_change_i |-> granted && $past(granted))

`ifndef SYNTHESIS
  // The controller sees SETTLE cycles of stable codes before the request
  // falls. The age counts the cycles since the last change, that one included.
  logic [3:0] settle_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_age_q <= '1;
    end else if (set_change_i) begin
      settle_age_q <= 4'd1;
    end else if (settle_age_q != '1) begin
      settle_age_q <= settle_age_q + 1'b1;
    end
  end

  `CPT_ASSERT(ReleaseSettled,
              release_win |-> !set_change_i && (5'(settle_age_q) + 5'd1 >= 5'(cfg_i.settle)))

  // A release at the head of a granted window with committed codes goes out
  // within one precharge, the window-end timings, SETTLE and the captures of
  // the last bursts. We count only the cycles in which no refresh is owed, and
  // we start again at every refresh, because each one brings its own tRFC. A
  // payback can take many tRFC when T_RFC is close to T_REFI, since further
  // refreshes fall due while it runs.
  logic [15:0] release_wait_q;
  logic [15:0] release_bound;
  logic        release_waits;

  assign release_waits = head.valid && (head.op == DceRelease) && granted && !dirty_i &&
                         (owed == '0);
  assign release_bound = 16'd16 + 16'(cfg_i.settle) + 16'(cfg_i.capture_timeout) +
                         16'd2 * (16'(cfg_i.t_rfc) + 16'(cfg_i.t_rp) + 16'(cfg_i.t_ras) +
                                  16'(cfg_i.t_rtp) + 16'(cfg_i.t_wr) + 16'(cfg_i.t_mod) +
                                  16'(cfg_i.t_mrd) + 16'(cfg_i.t_wtr_l) + 16'(cfg_i.t_wlo));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_wait_q <= '0;
    end else if (err_i.valid || release_win || ref_done || !head.valid ||
                 (head.op != DceRelease)) begin
      release_wait_q <= '0;
    end else if (release_waits && (release_wait_q != '1)) begin
      release_wait_q <= release_wait_q + 1'b1;
    end
  end

  `CPT_ASSERT(ReleaseProgress, release_wait_q <= release_bound)
`endif
  `CPT_ASSERT_KNOWN(OutputsKnown, {set_ok_o, win_idle_o, win_err_o, dfi_err_o, ref_err_o})

endmodule
