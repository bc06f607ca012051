// DFI PHY-master and update handshakes, bus ownership and controller checks.
// A window request raises dfi_phymstr_req (training, tracking) or dfi_phyupd_req
// (update) once both acks are low, and keeps it up until an ack or until the
// grant bound, counted from the request pulse, runs out. A PHY-master grant
// makes the block own the command port until the release. A request that
// comes while a granted window's release is queued waits for that release and
// only then starts its bound, because the release goes out behind the queued
// commands and the next job may ask before it has.

`include "cpt_assert.svh"

module cpt_dce_win
  import cpt_pkg::*;
  import cpt_dce_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  win_req_t  win_req_i,
    output win_done_t win_done_o,
    input  logic      err_i,
    input  logic      release_i,
    input  logic      release_pending_i,

    output logic                     dfi_phymstr_req_o,
    input  logic                     dfi_phymstr_ack_i,
    output logic     [          1:0] dfi_phymstr_type_o,
    output logic                     dfi_phymstr_state_sel_o,
    output logic                     dfi_phymstr_cs_state_o,
    output logic                     dfi_phyupd_req_o,
    input  logic                     dfi_phyupd_ack_i,
    output logic     [          1:0] dfi_phyupd_type_o,
    input  dfi_cmd_t [NumPhases-1:0] mc_cmd_i,

    output logic                    own_o,
    output logic                    granted_o,
    output logic                    grant_o,
    output win_kind_e               win_kind_o,
    output logic                    win_idle_o,
    output logic                    dfi_err_o,
    output logic                    req_err_o,
    output logic                    skip_o,
    output win_kind_e               skip_kind_o,
    output logic                    win_len_valid_o,
    output logic      [WinLenW-1:0] win_len_o
);

  dce_win_state_e               state_d;
  dce_win_state_e               state_q;
  win_kind_e                    kind_q;
  logic                         mstr_long_q;
  logic                         next_valid_q;
  win_kind_e                    next_kind_q;
  logic           [ BoundW-1:0] next_bound_q;
  logic           [ BoundW-1:0] bound_q;
  logic                         req_q;
  logic                         own_q;
  logic                         grant_q;
  logic                         done_q;
  logic                         done_granted_q;
  logic                         skip_q;
  win_kind_e                    skip_kind_q;
  logic                         req_err_q;
  logic                         dfi_err_q;
  logic                         ack_prev_q;
  logic           [WinLenW-1:0] len_q;
  logic                         len_valid_q;
  logic           [WinLenW-1:0] len_out_q;

  logic                         any_ack;
  logic                         kind_ack;
  logic                         new_req;
  logic                         bound_zero;
  logic                         granted;
  logic                         expire;
  logic                         take_next;
  logic                         next_start;
  logic                         req_rise;
  logic                         next_pick;
  logic                         cs_violation;
  logic           [ BoundW-1:0] bound_next;

  assign any_ack = dfi_phymstr_ack_i || dfi_phyupd_ack_i;
  assign kind_ack = (kind_q == WinUpdate) ? dfi_phyupd_ack_i : dfi_phymstr_ack_i;
  // A WREQ that leaves execute in the cycle of an error is dropped with it
  assign new_req = win_req_i.valid && (state_q == WinStIdle) && !next_valid_q && !err_i;
  assign bound_zero = (win_req_i.bound == '0);
  assign bound_next = bound_q - 1'b1;
  assign granted = (state_q == WinStPending) && req_q && kind_ack && !err_i;
  assign expire = (state_q == WinStPending) && !granted && !err_i && (bound_q == BoundW'(1));
  assign take_next = win_req_i.valid && (state_q == WinStGranted) && !next_valid_q && !err_i &&
                     release_pending_i;
  assign next_start = next_valid_q && !err_i && (state_q == WinStGranted) && release_i;
  assign next_pick = next_valid_q && (state_q == WinStIdle) && !err_i;
  assign req_rise = !req_q && !any_ack &&
                    ((new_req && !bound_zero) || next_pick ||
                     ((state_q == WinStPending) && !err_i && !expire));

  // Request state
  always_comb begin
    state_d = state_q;
    case (state_q)
      WinStIdle: begin
        if ((new_req && !bound_zero) || next_pick) begin
          state_d = WinStPending;
        end
      end
      WinStPending: begin
        if (err_i || expire) begin
          state_d = WinStIdle;
        end else if (granted) begin
          state_d = WinStGranted;
        end
      end
      WinStGranted: begin
        if (next_start) begin
          state_d = WinStPending;
        end else if (release_i) begin
          state_d = WinStIdle;
        end
      end
      default: state_d = WinStIdle;
    endcase
  end

  // Request that waits for the granted window to end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_kind_q  <= WinNone;
      next_bound_q <= '0;
    end else begin
      if (take_next && !bound_zero) begin
        next_valid_q <= 1'b1;
        next_kind_q  <= win_req_i.kind;
        next_bound_q <= win_req_i.bound;
      end else if (err_i || next_start || next_pick) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  // An ack is looked at only while the request is up, so an ack in the cycle
  // after the bound, or one still high from the last window, never grants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WinStIdle;
      kind_q <= WinNone;
      mstr_long_q <= 1'b0;
      bound_q <= '0;
      req_q <= 1'b0;
      own_q <= 1'b0;
      grant_q <= 1'b0;
    end else begin
      state_q <= state_d;
      grant_q <= granted;

      // The PHY-master type changes only as its request rises
      if (req_rise && next_pick && (next_kind_q != WinUpdate)) begin
        mstr_long_q <= (next_kind_q == WinTraining);
      end else if (req_rise && (state_q == WinStIdle) && !next_pick &&
                   (win_req_i.kind != WinUpdate)) begin
        mstr_long_q <= (win_req_i.kind == WinTraining);
      end else if (req_rise && (state_q == WinStPending) && (kind_q != WinUpdate)) begin
        mstr_long_q <= (kind_q == WinTraining);
      end
      case (state_q)
        WinStIdle: begin
          if (next_pick) begin
            kind_q  <= next_kind_q;
            bound_q <= next_bound_q;
            req_q   <= !any_ack;
          end else if (new_req && !bound_zero) begin
            kind_q  <= win_req_i.kind;
            bound_q <= win_req_i.bound;
            req_q   <= !any_ack;
          end
        end
        WinStPending: begin
          bound_q <= bound_next;
          if (err_i || expire) begin
            req_q <= 1'b0;
          end else if (granted) begin
            own_q <= (kind_q != WinUpdate);
          end else if (!any_ack) begin
            req_q <= 1'b1;
          end
        end
        WinStGranted: begin
          if (release_i) begin
            req_q <= 1'b0;
            own_q <= 1'b0;
          end
          if (next_start) begin
            kind_q  <= next_kind_q;
            bound_q <= next_bound_q;
          end
        end
        default: begin
          req_q <= 1'b0;
          own_q <= 1'b0;
        end
      endcase
    end
  end

  // Done, skip and request errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      done_granted_q <= 1'b0;
      skip_q <= 1'b0;
      skip_kind_q <= WinNone;
      req_err_q <= 1'b0;
    end else begin
      done_q <= granted || expire || ((new_req || take_next) && bound_zero);
      done_granted_q <= granted;
      skip_q <= expire || ((new_req || take_next) && bound_zero);
      if (expire) begin
        skip_kind_q <= kind_q;
      end else if (win_req_i.valid) begin
        skip_kind_q <= win_req_i.kind;
      end
      req_err_q <= win_req_i.valid && !err_i && !new_req && !take_next;
    end
  end

  // Controller checks: deselect on every phase while owned, ack held to the end
  always_comb begin
    cs_violation = 1'b0;
    for (int unsigned p = 0; p < NumPhases; p++) begin
      cs_violation |= !mc_cmd_i[p].cs_n;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_prev_q <= 1'b0;
      dfi_err_q  <= 1'b0;
    end else begin
      ack_prev_q <= kind_ack;
      dfi_err_q <= (own_q && cs_violation) ||
                   ((state_q == WinStGranted) && ack_prev_q && !kind_ack);
    end
  end

  // Window length from grant to release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q <= '0;
      len_valid_q <= 1'b0;
      len_out_q <= '0;
    end else begin
      if (granted) begin
        len_q <= WinLenW'(1);
      end else if ((state_q == WinStGranted) && (len_q != '1)) begin
        len_q <= len_q + 1'b1;
      end
      len_valid_q <= (state_q == WinStGranted) && release_i;
      if ((state_q == WinStGranted) && release_i) begin
        len_out_q <= len_q;
      end
    end
  end

  assign dfi_phymstr_req_o = req_q && (kind_q != WinUpdate);
  assign dfi_phymstr_type_o = mstr_long_q ? PhymstrTypeLong : PhymstrTypeShort;
  assign dfi_phymstr_state_sel_o = 1'b0;
  assign dfi_phymstr_cs_state_o = 1'b1;
  assign dfi_phyupd_req_o = req_q && (kind_q == WinUpdate);
  assign dfi_phyupd_type_o = PhyupdTypeShort;

  assign own_o = own_q;
  assign granted_o = (state_q == WinStGranted);
  assign grant_o = grant_q;
  assign win_kind_o = (state_q == WinStGranted) ? kind_q : WinNone;
  assign win_idle_o = (state_q == WinStIdle) && !next_valid_q;
  assign win_done_o = '{valid: done_q, granted: done_granted_q};
  assign dfi_err_o = dfi_err_q;
  assign req_err_o = req_err_q;
  assign skip_o = skip_q;
  assign skip_kind_o = skip_kind_q;
  assign win_len_valid_o = len_valid_q;
  assign win_len_o = len_out_q;

  // DFI rules
  `CPT_ASSERT(ErrorStartsNoRequest, err_i && (state_q == WinStIdle) |=> (state_q == WinStIdle) && !req_q)
  `CPT_ASSERT(ReqRisesOnlyAfterAckLow, $rose(req_q) |-> $past(!any_ack))
  `CPT_ASSERT(
      ReqHeldUntilAckOrBound,
      (state_q == WinStPending) && req_q && !kind_ack && !err_i && (bound_q != BoundW'(1)) |=> req_q)
  `CPT_ASSERT(ReqHeldWhileGranted, (state_q == WinStGranted) |-> req_q)
  `CPT_ASSERT(OwnOnlyWhenGranted, own_q |-> (state_q == WinStGranted) && (kind_q != WinUpdate))
  `CPT_ASSERT(OwnOnlyAfterAck, $rose(own_q) |-> $past(req_q && dfi_phymstr_ack_i))
  `CPT_ASSERT(PendingBoundLive, (state_q == WinStPending) |-> (bound_q != '0))
  `CPT_ASSERT(BoundCountsDown, (state_q == WinStPending) |=> bound_q == $past(bound_next)
                               || (state_q != WinStPending))
  `CPT_ASSERT(ExpireDone, expire |=> win_done_o.valid && !win_done_o.granted)
  `CPT_ASSERT(OneReqKind, !(dfi_phymstr_req_o && dfi_phyupd_req_o))
  `CPT_ASSERT(ReleaseOnlyGranted, release_i |-> (state_q == WinStGranted))
  `CPT_ASSERT_KNOWN(ReqKnown, {dfi_phymstr_req_o, dfi_phyupd_req_o, own_q})
  `CPT_COVER(GrantAtBound, granted && (bound_q == BoundW'(1)))
  `CPT_COVER(Expired, expire)
  `CPT_COVER(RequestWaitsForRelease, next_start)
  `CPT_ASSERT(TypeStableWhileLow, !dfi_phymstr_req_o && !$rose(dfi_phymstr_req_o) |=> $stable
                                  (dfi_phymstr_type_o) || dfi_phymstr_req_o)

endmodule
