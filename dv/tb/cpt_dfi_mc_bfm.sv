// Controller side of DFI: background traffic, window grants and handshake checks.
// The controller runs its own ACT/RD/WR/PRE/REF stream while it owns the bus and
// drains to all-banks-idle before it grants a PHY-master window. It keeps its own
// timing books and never looks at the block's commands to schedule, so its first
// command after a release (issued in the first cycle it may) checks that the block
// let every gating timing run out before releasing.

module cpt_dfi_mc_bfm
  import cpt_pkg::*;
  import cpt_dv_pkg::*;
(
  input  logic                     clk_i,
  output dfi_cmd_t [NumPhases-1:0] mc_cmd_o,
  input  dfi_cmd_t [NumPhases-1:0] phy_cmd_i,

  input  logic       phymstr_req_i,
  output logic       phymstr_ack_o,
  input  logic [1:0] phymstr_type_i,
  input  logic       phymstr_state_sel_i,
  input  logic       phymstr_cs_state_i,

  input  logic       phyupd_req_i,
  output logic       phyupd_ack_o,
  input  logic [1:0] phyupd_type_i,

  output logic block_owns_o,
  output logic upd_granted_o
);

  // Grant behaviour per window kind: 0 training, 1 tracking, 2 update
  typedef enum int {
    AckDelay,
    AckWithhold,
    AckLastCycle,
    AckAtBound
  } ack_mode_e;

  localparam int KindTraining = 0;
  localparam int KindTracking = 1;
  localparam int KindUpdate = 2;

  // Configuration, set by the tests
  ddr_timing_t timing = default_timing();
  bit          traffic_enable = 1'b0;
  int unsigned traffic_percent = 40;
  bit          aggressive_release = 1'b1;
  ack_mode_e   ack_mode[3] = '{AckDelay, AckDelay, AckDelay};
  int unsigned ack_delay[3] = '{8, 8, 8};
  int unsigned grant_bound[3] = '{0, 0, 0};
  bit          allow_early_withdraw = 1'b0;
  int unsigned violate_at = 0;
  int unsigned seed = 1;
  bit          verbose = 1'b0;

  // Results
  int unsigned errors = 0;
  int unsigned windows[3] = '{0, 0, 0};
  int unsigned withdrawn[3] = '{0, 0, 0};
  int unsigned requests[3] = '{0, 0, 0};
  int unsigned win_len_last = 0;
  int unsigned win_len_max = 0;
  int unsigned win_len_last_kind[3] = '{0, 0, 0};
  int unsigned win_len_max_kind[3] = '{0, 0, 0};
  int unsigned mc_commands = 0;
  int unsigned block_commands = 0;
  int unsigned releases_checked = 0;
  int unsigned violations_driven = 0;
  longint      cycle = 0;

  // Block's last commands in the current or last window
  longint blk_last_ref;
  longint blk_last_pre;
  longint blk_last_mrs;
  longint blk_last_wr;
  longint blk_last_rd;

  localparam longint Never = -1000000;

  // Controller's own bank books
  int     open_row[NumBanks];
  longint t_act[NumBanks];
  longint t_pre[NumBanks];
  longint t_rd[NumBanks];
  longint t_wr[NumBanks];
  longint t_rdwr_bg[4];
  longint t_wr_bg[4];
  longint t_prea;
  longint t_ref;
  longint t_rdwr;
  longint t_rd_any;
  longint t_wr_any;
  longint next_ref_due;

  // Handshake state
  int     mstr_kind;
  bit     mstr_req_q;
  bit     mstr_granted;
  longint mstr_start;
  longint mstr_grant;
  logic [1:0] mstr_type_q;
  logic   mstr_sel_q;
  logic   mstr_cs_q;
  bit     mstr_drain;
  bit     mstr_ack_late;

  bit     upd_req_q;
  bit     upd_granted;
  longint upd_start;
  longint upd_grant;
  bit     upd_drain;

  bit     post_release;
  longint last_release_fall = -1000000;
  bit     violated;
  int unsigned rng;

  function automatic void fail(string msg);
    errors++;
    $error("[mc] cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int unsigned rand_below(int unsigned n);
    return (n == 0) ? 0 : (xorshift(rng) % n);
  endfunction

  function automatic void clear_books();
    for (int b = 0; b < NumBanks; b++) begin
      open_row[b] = -1;
      t_act[b] = Never;
      t_pre[b] = Never;
      t_rd[b] = Never;
      t_wr[b] = Never;
    end
    for (int g = 0; g < 4; g++) begin
      t_rdwr_bg[g] = Never;
      t_wr_bg[g] = Never;
    end
    t_prea = Never;
    t_ref = Never;
    t_rdwr = Never;
    t_rd_any = Never;
    t_wr_any = Never;
  endfunction

  function automatic void clear_block_books();
    blk_last_ref = Never;
    blk_last_pre = Never;
    blk_last_mrs = Never;
    blk_last_wr = Never;
    blk_last_rd = Never;
  endfunction

  initial begin
    mc_cmd_o = {NumPhases{DfiDeselect}};
    phymstr_ack_o = 1'b0;
    phyupd_ack_o = 1'b0;
    clear_books();
    clear_block_books();
    mstr_req_q = 1'b0;
    mstr_granted = 1'b0;
    mstr_drain = 1'b0;
    mstr_ack_late = 1'b0;
    upd_req_q = 1'b0;
    upd_granted = 1'b0;
    upd_drain = 1'b0;
    post_release = 1'b0;
    violated = 1'b0;
    next_ref_due = 0;
    rng = 32'h1234_5678;
  end

  function automatic void reseed(int unsigned value);
    rng = (value == 0) ? 32'h1234_5678 : value;
  endfunction

  assign block_owns_o = mstr_granted && phymstr_req_i;
  assign upd_granted_o = upd_granted && phyupd_req_i;

  // Legality by the controller's own books
  function automatic bit any_open();
    for (int b = 0; b < NumBanks; b++) if (open_row[b] >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit can_precharge(int b, longint now);
    if (open_row[b] < 0) return 1'b1;
    return (now - t_act[b] >= timing.t_ras) && (now - t_rd[b] >= timing.t_rtp) &&
           (now - t_wr[b] >= timing.t_wr);
  endfunction

  function automatic bit can_precharge_all(longint now);
    for (int b = 0; b < NumBanks; b++) if (!can_precharge(b, now)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit rp_done(int b, longint now);
    return (now - t_pre[b] >= timing.t_rp) && (now - t_prea >= timing.t_rp);
  endfunction

  function automatic bit can_activate(int b, longint now);
    return open_row[b] < 0 && rp_done(b, now) && (now - t_ref >= timing.t_rfc);
  endfunction

  function automatic bit can_read(int b, longint now);
    int g = b >> 2;
    return open_row[b] >= 0 && (now - t_act[b] >= timing.t_rcd) &&
           (now - t_rdwr_bg[g] >= timing.t_ccd_l) && (now - t_rdwr >= timing.t_ccd_s) &&
           (now - t_wr_bg[g] >= timing.t_wtr_l) && (now - t_wr_any >= timing.t_wtr_s);
  endfunction

  function automatic bit can_write(int b, longint now);
    int g = b >> 2;
    return open_row[b] >= 0 && (now - t_act[b] >= timing.t_rcd) &&
           (now - t_rdwr_bg[g] >= timing.t_ccd_l) && (now - t_rdwr >= timing.t_ccd_s) &&
           (now - t_rd_any >= timing.t_rtw);
  endfunction

  function automatic bit idle_settled(longint now);
    if (any_open()) return 1'b0;
    for (int b = 0; b < NumBanks; b++) if (!rp_done(b, now)) return 1'b0;
    return now - t_ref >= timing.t_rfc;
  endfunction

  // Book one of the controller's own commands issued in cycle now
  function automatic void book(ddr_cmd_e cmd, int b, int row, longint now);
    int g = b >> 2;
    case (cmd)
      CmdAct: begin
        open_row[b] = row;
        t_act[b] = now;
      end
      CmdRd: begin
        t_rd[b] = now;
        t_rdwr_bg[g] = now;
        t_rdwr = now;
        t_rd_any = now;
      end
      CmdWr: begin
        t_wr[b] = now;
        t_rdwr_bg[g] = now;
        t_wr_bg[g] = now;
        t_rdwr = now;
        t_wr_any = now;
      end
      CmdPre: begin
        open_row[b] = -1;
        t_pre[b] = now;
      end
      CmdPreAll: begin
        for (int k = 0; k < NumBanks; k++) open_row[k] = -1;
        t_prea = now;
      end
      CmdRef: begin
        t_ref = now;
        next_ref_due = now + timing.t_refi;
      end
      default: ;
    endcase
    mc_commands++;
  endfunction

  // Choose this cycle's command while the controller owns the bus
  function automatic dfi_cmd_t traffic(longint now, output bit issued);
    int b;
    int choice;
    issued = 1'b0;
    if (now >= next_ref_due) begin
      if (any_open()) begin
        if (can_precharge_all(now)) begin
          book(CmdPreAll, 0, 0, now);
          issued = 1'b1;
          return encode(CmdPreAll, 0, 0);
        end
        return DfiDeselect;
      end
      if (idle_settled(now)) begin
        book(CmdRef, 0, 0, now);
        issued = 1'b1;
        return encode(CmdRef, 0, 0);
      end
      return DfiDeselect;
    end
    if (!traffic_enable || rand_below(100) >= traffic_percent) return DfiDeselect;
    b = rand_below(NumBanks);
    if (open_row[b] < 0) begin
      if (can_activate(b, now)) begin
        int row = rand_below(1 << 15) + 1;
        book(CmdAct, b, row, now);
        issued = 1'b1;
        return encode(CmdAct, b, row);
      end
      return DfiDeselect;
    end
    choice = rand_below(10);
    if (choice < 6 && can_read(b, now)) begin
      book(CmdRd, b, 0, now);
      issued = 1'b1;
      return encode(CmdRd, b, rand_below(128) << 3);
    end
    if (choice >= 6 && choice < 9 && can_write(b, now)) begin
      book(CmdWr, b, 0, now);
      issued = 1'b1;
      return encode(CmdWr, b, rand_below(128) << 3);
    end
    if (choice == 9 && can_precharge(b, now)) begin
      book(CmdPre, b, 0, now);
      issued = 1'b1;
      return encode(CmdPre, b, 0);
    end
    return DfiDeselect;
  endfunction

  // Drain toward the state a grant promises: every bank idle, timings run out
  function automatic dfi_cmd_t drain(longint now);
    if (any_open() && can_precharge_all(now)) begin
      book(CmdPreAll, 0, 0, now);
      return encode(CmdPreAll, 0, 0);
    end
    return DfiDeselect;
  endfunction

  // Check the first controller command after a release against the block's last ones
  function automatic void check_release(longint now, ddr_cmd_e cmd);
    releases_checked++;
    if (now - blk_last_ref < timing.t_rfc) begin
      fail($sformatf("%s %0d cycles after the block's REF, tRFC %0d", cmd_name(cmd),
                     now - blk_last_ref, timing.t_rfc));
    end
    if (now - blk_last_pre < timing.t_rp) begin
      fail($sformatf("%s %0d cycles after the block's PRE, tRP %0d", cmd_name(cmd),
                     now - blk_last_pre, timing.t_rp));
    end
    if (now - blk_last_mrs < timing.t_mod) begin
      fail($sformatf("%s %0d cycles after the block's MRS, tMOD %0d", cmd_name(cmd),
                     now - blk_last_mrs, timing.t_mod));
    end
    if (now - blk_last_mrs < timing.t_mrd) begin
      fail($sformatf("%s %0d cycles after the block's MRS, tMRD %0d", cmd_name(cmd),
                     now - blk_last_mrs, timing.t_mrd));
    end
    if (now - blk_last_wr < timing.t_wr) begin
      fail($sformatf("%s %0d cycles after the block's WR, tWR %0d", cmd_name(cmd),
                     now - blk_last_wr, timing.t_wr));
    end
    if (now - blk_last_wr < timing.t_wtr_l) begin
      fail($sformatf("%s %0d cycles after the block's WR, tWTR_L %0d", cmd_name(cmd),
                     now - blk_last_wr, timing.t_wtr_l));
    end
    if (now - blk_last_rd < timing.t_rtp) begin
      fail($sformatf("%s %0d cycles after the block's RD, tRTP %0d", cmd_name(cmd),
                     now - blk_last_rd, timing.t_rtp));
    end
  endfunction

  function automatic void record_window(int kind, longint start, longint fall);
    int unsigned len = int'(fall - start);
    windows[kind]++;
    win_len_last = len;
    win_len_last_kind[kind] = len;
    last_release_fall = fall;
    if (len > win_len_max) win_len_max = len;
    if (len > win_len_max_kind[kind]) win_len_max_kind[kind] = len;
    if (verbose) $display("[mc] cycle %0d: window kind %0d released, %0d cycles", fall, kind, len);
  endfunction

  function automatic void record_withdraw(int kind, longint start, longint fall);
    int unsigned len = int'(fall - start);
    int unsigned waited;
    withdrawn[kind]++;
    // A request made while the previous window was being released counts its
    // bound from that release, and rises only once the old acknowledge is low
    waited = (start > last_release_fall && start - last_release_fall < grant_bound[kind]) ?
             int'(start - last_release_fall) : 0;
    if (grant_bound[kind] != 0 && !allow_early_withdraw &&
        (len > grant_bound[kind] || len + waited < grant_bound[kind])) begin
      fail($sformatf("request kind %0d withdrawn after %0d cycles without a grant, bound %0d",
                     kind, len, grant_bound[kind]));
    end
    if (verbose) $display("[mc] cycle %0d: request kind %0d withdrawn after %0d cycles", fall, kind, len);
  endfunction

  // Cycle in which the acknowledge should first be high
  function automatic longint ack_cycle(int kind, longint start);
    case (ack_mode[kind])
      AckDelay: return start + ack_delay[kind];
      AckLastCycle: return start + grant_bound[kind] - 1;
      AckAtBound: return start + grant_bound[kind];
      default: return -1;
    endcase
  endfunction

  // Per-cycle process. At each edge the inputs seen belong to cycle `cycle`, and the
  // outputs driven here belong to cycle `cycle + 1`.
  always @(posedge clk_i) begin
    longint now;
    longint next;
    dfi_cmd_t drive;
    bit issued;
    bit mstr_req;
    bit upd_req;
    bit mc_holds;
    ddr_op_t op;
    dfi_cmd_t [NumPhases-1:0] phases;
    logic mstr_ack_next;
    logic upd_ack_next;

    now = cycle;
    next = cycle + 1;
    mstr_req = (phymstr_req_i === 1'b1);
    upd_req = (phyupd_req_i === 1'b1);

    // Block's commands while it owns the bus
    if (block_owns_o) begin
      for (int p = 0; p < NumPhases; p++) begin
        op = decode(phy_cmd_i[p]);
        if (op.cmd != CmdDes && op.cmd != CmdNop) block_commands++;
        case (op.cmd)
          CmdRef: blk_last_ref = now;
          CmdPre, CmdPreAll: blk_last_pre = now;
          CmdMrs: blk_last_mrs = now;
          CmdWr: blk_last_wr = now;
          CmdRd: blk_last_rd = now;
          default: ;
        endcase
      end
    end

    // PHY-master handshake
    if (mstr_req && !mstr_req_q) begin
      if (phymstr_ack_o) fail("phymstr request rose while the previous acknowledge is high");
      mstr_start = now;
      mstr_type_q = phymstr_type_i;
      mstr_sel_q = phymstr_state_sel_i;
      mstr_cs_q = phymstr_cs_state_i;
      mstr_kind = (phymstr_type_i == 2'd0) ? KindTracking : KindTraining;
      requests[mstr_kind]++;
      if (!(phymstr_type_i inside {2'd0, 2'd3})) begin
        fail($sformatf("phymstr type %0d", phymstr_type_i));
      end
      if (phymstr_state_sel_i !== 1'b0) fail("phymstr state_sel is not 0");
      if (phymstr_cs_state_i !== 1'b1) fail("phymstr cs_state is not 1");
      mstr_drain = (ack_mode[mstr_kind] != AckWithhold);
      mstr_ack_late = 1'b0;
      clear_block_books();
    end
    if (mstr_req && mstr_req_q) begin
      if (phymstr_type_i !== mstr_type_q || phymstr_state_sel_i !== mstr_sel_q ||
          phymstr_cs_state_i !== mstr_cs_q) begin
        fail("phymstr type or select changed while the request is high");
      end
    end
    if (mstr_req && phymstr_ack_o && !mstr_granted) begin
      mstr_granted = 1'b1;
      mstr_grant = now;
    end
    if (!mstr_req && mstr_req_q) begin
      if (mstr_granted) begin
        record_window(mstr_kind, mstr_grant, now);
        post_release = aggressive_release;
      end else begin
        record_withdraw(mstr_kind, mstr_start, now);
      end
      mstr_granted = 1'b0;
      mstr_drain = 1'b0;
    end

    // Update handshake
    if (upd_req) begin
      if (phyupd_type_i !== 2'd0) fail($sformatf("phyupd type %0d", phyupd_type_i));
    end
    if (upd_req && !upd_req_q) begin
      if (phyupd_ack_o) fail("phyupd request rose while the previous acknowledge is high");
      upd_start = now;
      requests[KindUpdate]++;
      upd_drain = (ack_mode[KindUpdate] != AckWithhold);
    end
    if (upd_req && phyupd_ack_o && !upd_granted) begin
      upd_granted = 1'b1;
      upd_grant = now;
    end
    if (!upd_req && upd_req_q) begin
      if (upd_granted) record_window(KindUpdate, upd_grant, now);
      else record_withdraw(KindUpdate, upd_start, now);
      upd_granted = 1'b0;
      upd_drain = 1'b0;
    end
    mstr_req_q = mstr_req;
    upd_req_q = upd_req;

    // Acknowledges for the next cycle
    mstr_ack_next = phymstr_ack_o;
    upd_ack_next = phyupd_ack_o;
    if (!mstr_req) begin
      mstr_ack_next = 1'b0;
    end else if (!phymstr_ack_o && mstr_drain && ack_mode[mstr_kind] != AckWithhold &&
                 next >= ack_cycle(mstr_kind, mstr_start)) begin
      if (idle_settled(next)) mstr_ack_next = 1'b1;
      // An acknowledge in the cycle the request falls is ignored by the block
      // anyway, so only the last-cycle grant needs the bus drained in time
      else if (ack_mode[mstr_kind] == AckLastCycle && next == ack_cycle(mstr_kind, mstr_start)) begin
        fail("not drained in time for the programmed acknowledge cycle");
      end
    end
    // An acknowledge in the cycle the request falls: raise it exactly then
    if (mstr_req && ack_mode[mstr_kind] == AckAtBound && next == ack_cycle(mstr_kind, mstr_start)) begin
      mstr_ack_next = 1'b1;
    end
    if (!upd_req) begin
      upd_ack_next = 1'b0;
    end else if (!phyupd_ack_o && upd_drain &&
                 next >= ack_cycle(KindUpdate, upd_start) && next - t_rdwr >= 8) begin
      upd_ack_next = 1'b1;
    end
    if (upd_req && ack_mode[KindUpdate] == AckAtBound && next == ack_cycle(KindUpdate, upd_start)) begin
      upd_ack_next = 1'b1;
    end

    // Commands for the next cycle
    mc_holds = !(mstr_req && (mstr_drain || mstr_granted)) && !(upd_req && (upd_drain || upd_granted));
    drive = DfiDeselect;
    issued = 1'b0;
    if (mstr_granted && mstr_req) begin
      if (violate_at != 0 && !violated && next - mstr_grant >= violate_at) begin
        drive = encode(CmdNop, 0, 0);
        violated = 1'b1;
        violations_driven++;
      end
    end else if (mstr_req && mstr_drain) begin
      drive = drain(next);
    end else if (mc_holds) begin
      if (post_release) begin
        int pick;
        ddr_cmd_e cmd;
        pick = rand_below(3);
        cmd = (pick == 0) ? CmdAct : (pick == 1) ? CmdRef : CmdPreAll;
        post_release = 1'b0;
        for (int b = 0; b < NumBanks; b++) open_row[b] = -1;
        check_release(next, cmd);
        if (cmd == CmdAct) begin
          int bank;
          bank = rand_below(NumBanks);
          book(CmdAct, bank, 7, next);
          drive = encode(CmdAct, bank, 7);
        end else begin
          book(cmd, 0, 0, next);
          drive = encode(cmd, 0, 0);
        end
      end else begin
        drive = traffic(next, issued);
      end
    end
    phases = {NumPhases{DfiDeselect}};
    phases[rand_below(NumPhases)] = drive;
    mc_cmd_o <= phases;
    phymstr_ack_o <= mstr_ack_next;
    phyupd_ack_o <= upd_ack_next;
    cycle <= cycle + 1;
  end

endmodule
