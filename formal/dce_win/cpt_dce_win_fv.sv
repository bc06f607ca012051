// Window handshakes against a controller that keeps the DFI rules

module cpt_dce_win_fv
  import cpt_pkg::*;
  import cpt_dce_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input win_req_t                 win_req_i,
  input logic                     err_i,
  input logic                     release_i,
  input logic                     release_pending_i,
  input logic                     dfi_phymstr_ack_i,
  input logic                     dfi_phyupd_ack_i,
  input dfi_cmd_t [NumPhases-1:0] mc_cmd_i
);

  win_done_t               win_done;
  logic                    phymstr_req;
  logic [1:0]              phymstr_type;
  logic                    phymstr_state_sel;
  logic                    phymstr_cs_state;
  logic                    phyupd_req;
  logic [1:0]              phyupd_type;
  logic                    own;
  logic                    granted;
  logic                    grant;
  win_kind_e               win_kind;
  logic                    win_idle;
  logic                    dfi_err;
  logic                    req_err;
  logic                    skip;
  win_kind_e               skip_kind;
  logic                    win_len_valid;
  logic [WinLenW-1:0]      win_len;

  cpt_dce_win u_dut (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .win_req_i              (win_req_i),
    .win_done_o             (win_done),
    .err_i                  (err_i),
    .release_i              (release_i),
    .release_pending_i      (release_pending_i),
    .dfi_phymstr_req_o      (phymstr_req),
    .dfi_phymstr_ack_i      (dfi_phymstr_ack_i),
    .dfi_phymstr_type_o     (phymstr_type),
    .dfi_phymstr_state_sel_o(phymstr_state_sel),
    .dfi_phymstr_cs_state_o (phymstr_cs_state),
    .dfi_phyupd_req_o       (phyupd_req),
    .dfi_phyupd_ack_i       (dfi_phyupd_ack_i),
    .dfi_phyupd_type_o      (phyupd_type),
    .mc_cmd_i               (mc_cmd_i),
    .own_o                  (own),
    .granted_o              (granted),
    .grant_o                (grant),
    .win_kind_o             (win_kind),
    .win_idle_o             (win_idle),
    .dfi_err_o              (dfi_err),
    .req_err_o              (req_err),
    .skip_o                 (skip),
    .skip_kind_o            (skip_kind),
    .win_len_valid_o        (win_len_valid),
    .win_len_o              (win_len)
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

  // Previous cycle of the handshake
  logic phymstr_req_q;
  logic phymstr_ack_q;
  logic phyupd_req_q;
  logic phyupd_ack_q;
  logic any_ack_q;
  logic hold_due_q;
  logic request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phymstr_req_q <= 1'b0;
      phymstr_ack_q <= 1'b0;
      phyupd_req_q <= 1'b0;
      phyupd_ack_q <= 1'b0;
      any_ack_q <= 1'b1;
      hold_due_q <= 1'b0;
      request_q <= 1'b0;
    end else begin
      // A request that arrives with an error is dropped with it
      request_q <= win_req_i.valid && !err_i && (win_idle || (granted && !u_dut.next_valid_q &&
                                                              release_pending_i));
      phymstr_req_q <= phymstr_req;
      phymstr_ack_q <= dfi_phymstr_ack_i;
      phyupd_req_q <= phyupd_req;
      phyupd_ack_q <= dfi_phyupd_ack_i;
      any_ack_q <= dfi_phymstr_ack_i || dfi_phyupd_ack_i;
      hold_due_q <= !win_idle && !granted && (phymstr_req || phyupd_req) &&
                    !(win_kind_ack(u_dut.kind_q)) && !err_i && u_dut.bound_q != BoundW'(1);
    end
  end

  function automatic logic win_kind_ack(win_kind_e kind);
    return kind == WinUpdate ? dfi_phyupd_ack_i : dfi_phymstr_ack_i;
  endfunction

  // Controller: an ack rises only on a request and stays up while the request does
  always_comb begin
    if (rst_ni && !init_q) begin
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

  // Engine: a release comes only in a granted window, requests name a window kind
  always_comb begin
    if (release_i) begin
      assume (granted);
    end
    if (win_req_i.valid) begin
      assume (win_req_i.kind != WinNone);
    end
  end

  // Request in progress, seen from the ports
  logic                  waiting_q;
  logic [BoundW:0]       age_q;
  logic [BoundW-1:0]     bound_q;
  logic                  accept;

  assign accept = win_req_i.valid && win_req_i.bound != '0 && !err_i &&
                  (win_idle || (granted && !u_dut.next_valid_q && release_pending_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      age_q <= '0;
      bound_q <= '0;
    end else if (accept) begin
      waiting_q <= 1'b1;
      age_q <= (BoundW + 1)'(1);
      bound_q <= win_req_i.bound;
    end else if (waiting_q && (win_done.valid || err_i)) begin
      waiting_q <= 1'b0;
      age_q <= '0;
    end else if (waiting_q && !u_dut.next_valid_q) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni && !init_q) begin
      // Exclusive ownership: the command port is ours only under a PHY-master ack
      if (own) begin
        assert (dfi_phymstr_ack_i);
        assert (phymstr_req);
        assert (!phyupd_req);
        assert (granted);
      end
      assert (!(phymstr_req && phyupd_req));

      // A request rises only once both acks are low
      if ((phymstr_req && !phymstr_req_q) || (phyupd_req && !phyupd_req_q)) begin
        assert (!any_ack_q);
      end

      // A request is held until its ack or the bound
      if (hold_due_q) begin
        assert (phymstr_req || phyupd_req);
      end

      // Progress: done within the bound plus one cycle, and only for a request
      if (waiting_q) begin
        assert (age_q <= {1'b0, bound_q} + 1'b1);
      end
      if (win_done.valid) begin
        assert (waiting_q || request_q);
      end

      // Invariants for the induction
      if (waiting_q) begin
        assert (u_dut.state_q == WinStPending || u_dut.done_q || u_dut.next_valid_q);
      end
      if (u_dut.next_valid_q) begin
        assert (waiting_q);
        assert (u_dut.state_q != WinStPending);
        assert ({1'b0, u_dut.next_bound_q} + age_q == {1'b0, bound_q} + 1'b1);
        assert (u_dut.next_bound_q != '0);
        assert (u_dut.next_kind_q != WinNone);
      end
      if (u_dut.state_q == WinStPending) begin
        assert (waiting_q);
        assert ({1'b0, u_dut.bound_q} + age_q == {1'b0, bound_q} + 1'b1);
        assert (u_dut.bound_q != '0);
      end
      if (u_dut.state_q == WinStGranted) begin
        assert (u_dut.req_q);
      end
      assert (u_dut.state_q != 2'd3);
      assert (u_dut.kind_q != WinNone || u_dut.state_q == WinStIdle);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni && !init_q) begin
      cover (own && win_kind == WinTraining);
      cover (u_dut.next_valid_q && release_i);
      cover (win_done.valid && win_done.granted && phyupd_req);
      cover (win_done.valid && !win_done.granted && waiting_q && age_q > 3);
      cover (u_dut.state_q == WinStPending && !phymstr_req && !phyupd_req);
      cover (win_len_valid && win_len > 2);
    end
  end

endmodule
