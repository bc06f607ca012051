// Unit testbench for the DRAM command engine

module tb_cpt_dce;
  import cpt_pkg::*;

  localparam int unsigned Watchdog = 200000;
  localparam int unsigned CapLatency = 24;
  localparam longint Never = -1000000;

  // Decoded command kinds
  typedef enum int {
    KAct,
    KPre,
    KPreAll,
    KRef,
    KMrs,
    KRd,
    KWr,
    KLvl
  } kind_e;

  typedef struct {
    longint cyc;
    kind_e  kind;
    int     bank;
    int     addr;
    bit     owned;
  } cmd_rec_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cyc = 0;
  int errors = 0;

  always #2 clk = ~clk;

  // DUT ports
  dce_cfg_t                  cfg;
  dce_req_t                  seq_req;
  logic                      seq_ready;
  dce_req_t                  edge_req;
  logic                      edge_ready;
  logic                      edge_owner;
  win_req_t                  win_req;
  win_done_t                 win_done;
  logic                      phymstr_req;
  logic                      phymstr_ack;
  logic      [          1:0] phymstr_type;
  logic                      phymstr_state_sel;
  logic                      phymstr_cs_state;
  logic                      phyupd_req;
  logic                      phyupd_ack;
  logic      [          1:0] phyupd_type;
  dfi_cmd_t  [NumPhases-1:0] mc_cmd;
  dfi_cmd_t  [NumPhases-1:0] phy_cmd;
  desc_t                     desc;
  logic                      wr_data_req;
  logic                      wl_pulse;
  logic                      set_change;
  logic                      code_change;
  logic                      dirty;
  logic                      bursts_busy;
  err_t                      err;
  logic                      set_ok;
  logic                      set_frozen;
  win_kind_e                 win_kind;
  logic                      win_idle;
  logic                      ref_owed_evt;
  logic                      dfi_err;
  logic                      ref_err;
  logic                      win_err;
  logic                      skip;
  win_kind_e                 skip_kind;
  logic                      win_len_valid;
  logic      [         15:0] win_len;
  ureg_req_t                 ureg_req;
  ureg_rsp_t                 ureg_rsp;

  cpt_dce dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cfg_i                  (cfg),
      .seq_req_i              (seq_req),
      .seq_ready_o            (seq_ready),
      .edge_req_i             (edge_req),
      .edge_ready_o           (edge_ready),
      .edge_owner_i           (edge_owner),
      .win_req_i              (win_req),
      .win_done_o             (win_done),
      .dfi_phymstr_req_o      (phymstr_req),
      .dfi_phymstr_ack_i      (phymstr_ack),
      .dfi_phymstr_type_o     (phymstr_type),
      .dfi_phymstr_state_sel_o(phymstr_state_sel),
      .dfi_phymstr_cs_state_o (phymstr_cs_state),
      .dfi_phyupd_req_o       (phyupd_req),
      .dfi_phyupd_ack_i       (phyupd_ack),
      .dfi_phyupd_type_o      (phyupd_type),
      .mc_cmd_i               (mc_cmd),
      .phy_cmd_o              (phy_cmd),
      .desc_o                 (desc),
      .wr_data_req_o          (wr_data_req),
      .wl_pulse_o             (wl_pulse),
      .set_change_i           (code_change),
      .dirty_i                (dirty),
      .bursts_busy_i          (bursts_busy),
      .err_i                  (err),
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
      .ureg_req_i             (ureg_req),
      .ureg_rsp_o             (ureg_rsp)
  );

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
  endtask

  // ---------------------------------------------------------------------------
  // Context guard model
  // ---------------------------------------------------------------------------

  // A setting write offered in a cycle lands when the window is open and not
  // frozen, and its code change shows one cycle later. A refused write is the
  // guard's WINDOW error and changes nothing.
  bit  model_wr = 1'b0;
  bit  model_landed_q = 1'b0;
  int  n_wr_landed = 0;
  int  n_wr_refused = 0;

  assign code_change = set_change || model_landed_q;

  always @(posedge clk) begin
    if (rst_n && model_wr && set_ok && !set_frozen) n_wr_landed++;
    if (rst_n && model_wr && !(set_ok && !set_frozen)) n_wr_refused++;
    model_landed_q <= rst_n && model_wr && set_ok && !set_frozen;
  end

  // ---------------------------------------------------------------------------
  // Controller stub
  // ---------------------------------------------------------------------------

  // Ack at index delay after the request is first seen (index 0), or never;
  // the ack falls hold cycles after the request does
  int ctl_delay = 4;
  bit ctl_never = 1'b0;
  int ctl_hold = 0;
  bit ctl_prea_at_ack = 1'b0;
  bit ctl_act_after = 1'b0;
  bit ctl_drop_early = 1'b0;

  typedef enum int {
    CtlIdle,
    CtlWait,
    CtlAcked
  } ctl_state_e;

  ctl_state_e                 ms_state = CtlIdle;
  ctl_state_e                 us_state = CtlIdle;
  longint                     ms_rise;
  longint                     us_rise;
  int                         ms_hold;
  int                         us_hold;
  int                         act_after_count = -1;

  // Commands the tests place on the controller side, one cycle each
  dfi_cmd_t   [NumPhases-1:0] test_cmd;
  bit                         test_cmd_valid = 1'b0;

  function automatic dfi_cmd_t mc_pins(kind_e kind, int bank, int addr);
    dfi_cmd_t pins;
    pins = DfiDeselect;
    pins.cs_n = 1'b0;
    pins.address = '0;
    pins.bg = 2'(bank >> 2);
    pins.ba = 2'(bank);
    case (kind)
      KAct: begin
        pins.act_n   = 1'b0;
        pins.address = 18'(addr);
      end
      KPreAll: begin
        pins.address[AddrCasN] = 1'b1;
        pins.address[AddrAp]   = 1'b1;
      end
      KPre: pins.address[AddrCasN] = 1'b1;
      KRef: pins.address[AddrWeN] = 1'b1;
      default: ;
    endcase
    return pins;
  endfunction

  always @(posedge clk) begin
    dfi_cmd_t [NumPhases-1:0] next_cmd;
    next_cmd = {NumPhases{DfiDeselect}};

    // PHY-master side
    case (ms_state)
      CtlIdle: begin
        if (phymstr_req) begin
          ms_rise  = cyc;
          ms_state = CtlWait;
          if (!ctl_never && ctl_delay == 1) begin
            phymstr_ack <= 1'b1;
            ms_state = CtlAcked;
            if (ctl_prea_at_ack) next_cmd[0] = mc_pins(KPreAll, 0, 0);
          end
        end
      end
      CtlWait: begin
        if (!ctl_never && (cyc + 1 == ms_rise + ctl_delay)) begin
          phymstr_ack <= 1'b1;
          ms_state = CtlAcked;
          if (ctl_prea_at_ack) next_cmd[0] = mc_pins(KPreAll, 0, 0);
        end else if (!phymstr_req && (ctl_never || (cyc + 1 > ms_rise + ctl_delay))) begin
          ms_state = CtlIdle;
        end
      end
      CtlAcked: begin
        if (ctl_drop_early) begin
          phymstr_ack <= 1'b0;
        end
        if (!phymstr_req) begin
          if (ms_hold >= ctl_hold) begin
            phymstr_ack <= 1'b0;
            ms_state = CtlIdle;
            ms_hold  = 0;
            if (ctl_act_after) act_after_count = 0;
          end else begin
            ms_hold++;
          end
        end
      end
      default: ;
    endcase

    // Update side
    case (us_state)
      CtlIdle: begin
        if (phyupd_req) begin
          us_rise  = cyc;
          us_state = CtlWait;
          if (!ctl_never && ctl_delay == 1) begin
            phyupd_ack <= 1'b1;
            us_state = CtlAcked;
          end
        end
      end
      CtlWait: begin
        if (!ctl_never && (cyc + 1 == us_rise + ctl_delay)) begin
          phyupd_ack <= 1'b1;
          us_state = CtlAcked;
        end else if (!phyupd_req && (ctl_never || (cyc + 1 > us_rise + ctl_delay))) begin
          us_state = CtlIdle;
        end
      end
      CtlAcked: begin
        if (!phyupd_req) begin
          if (us_hold >= ctl_hold) begin
            phyupd_ack <= 1'b0;
            us_state = CtlIdle;
            us_hold  = 0;
          end else begin
            us_hold++;
          end
        end
      end
      default: ;
    endcase

    // Controller traffic right after a release: ACT at once, PREA after tRAS
    if (act_after_count == 0) begin
      next_cmd[2] = mc_pins(KAct, 0, 0);
      act_after_count = 1;
    end else if (act_after_count > 0) begin
      act_after_count++;
      if (act_after_count == int'(cfg.t_ras) + 2) begin
        next_cmd[2] = mc_pins(KPreAll, 0, 0);
        act_after_count = -1;
      end
    end

    if (test_cmd_valid) begin
      next_cmd = test_cmd;
      test_cmd_valid = 1'b0;
    end
    mc_cmd <= next_cmd;
  end

  // ---------------------------------------------------------------------------
  // Capture model: bursts stay busy for CapLatency cycles after the descriptor
  // ---------------------------------------------------------------------------

  longint cap_due[$];

  always @(posedge clk) begin
    if (desc.valid && rst_n) cap_due.push_back(cyc + CapLatency);
    while (cap_due.size() > 0 && cap_due[0] <= cyc) void'(cap_due.pop_front());
    if (!rst_n || err.valid) cap_due.delete();
    bursts_busy <= (cap_due.size() > 0);
  end

  // ---------------------------------------------------------------------------
  // DRAM timing checker and monitors
  // ---------------------------------------------------------------------------

  cmd_rec_t  log_q                    [ $];
  bit        tb_own_q = 1'b0;
  bit        own_now;
  bit        wr_req_prev = 1'b0;
  longint    last_act;
  longint    last_pre;
  longint    last_ref;
  longint    last_mrs;
  longint    last_rd;
  longint    last_wr;
  longint    last_lvl;
  longint    last_set;
  longint    last_rd_bg               [ 4];
  longint    last_wr_bg               [ 4];
  bit        bank_open                [16];
  bit        wl_mode;
  bit        mpr_mode;
  bit        vref_mode;

  // Event counters
  int        n_dfi_err = 0;
  int        n_win_err = 0;
  int        n_ref_err = 0;
  int        n_owed_evt = 0;
  int        n_skip = 0;
  int        n_done = 0;
  int        n_granted = 0;
  int        n_len = 0;
  int        last_len = 0;
  longint    last_done_cyc = 0;
  longint    req_fall_cyc = 0;
  win_kind_e last_skip_kind = WinNone;
  bit        prev_req = 1'b0;
  bit        prev_granted = 1'b0;
  bit        prev_frozen = 1'b0;
  bit        last_granted = 1'b0;
  longint    last_err_cyc = 0;

  task automatic checker_clear();
    last_act = Never;
    last_pre = Never;
    last_ref = Never;
    last_mrs = Never;
    last_rd  = Never;
    last_wr  = Never;
    last_lvl = Never;
    last_set = Never;
    for (int g = 0; g < 4; g++) begin
      last_rd_bg[g] = Never;
      last_wr_bg[g] = Never;
    end
    for (int b = 0; b < 16; b++) bank_open[b] = 1'b0;
    wl_mode   = 1'b0;
    mpr_mode  = 1'b0;
    vref_mode = 1'b0;
    log_q.delete();
  endtask

  task automatic need(string what, longint since, int unsigned value);
    longint gap;
    gap = cyc - since;
    if (gap < longint'(value)) fail($sformatf("%s: %0d cycles, needs %0d", what, gap, value));
  endtask

  function automatic bit all_closed();
    for (int b = 0; b < 16; b++) if (bank_open[b]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_cmd(kind_e kind, int bank, int addr, bit owned);
    int bg;
    bg = bank >> 2;
    case (kind)
      KAct: begin
        if (bank_open[bank]) fail($sformatf("ACT to open bank %0d", bank));
        need("ACT after ACT (tRCD)", last_act, cfg.t_rcd);
        need("ACT after PRE (tRP)", last_pre, cfg.t_rp);
        need("ACT after REF (tRFC)", last_ref, cfg.t_rfc);
        need("ACT after MRS (tMOD)", last_mrs, cfg.t_mod);
        bank_open[bank] = 1'b1;
        last_act = cyc;
      end
      KRd, KWr: begin
        if (!bank_open[bank] && !(kind == KRd && mpr_mode)) begin
          fail($sformatf("%s to closed bank %0d", kind == KRd ? "RD" : "WR", bank));
        end
        need("RD/WR after ACT (tRCD)", last_act, cfg.t_rcd);
        need("RD/WR after REF (tRFC)", last_ref, cfg.t_rfc);
        need("RD/WR after MRS (tMOD)", last_mrs, cfg.t_mod);
        if (owned) need("burst after setting change (SETTLE)", last_set, cfg.settle);
        if (kind == KRd) begin
          need("RD after RD same group (tCCD_L)", last_rd_bg[bg], cfg.t_ccd_l);
          need("RD after RD (tCCD_S)", last_rd, cfg.t_ccd_s);
          need("RD after WR same group (tWTR_L)", last_wr_bg[bg], cfg.t_wtr_l);
          need("RD after WR (tWTR_S)", last_wr, cfg.t_wtr_s);
          last_rd = cyc;
          last_rd_bg[bg] = cyc;
        end else begin
          need("WR after WR same group (tCCD_L)", last_wr_bg[bg], cfg.t_ccd_l);
          need("WR after WR (tCCD_S)", last_wr, cfg.t_ccd_s);
          need("WR after RD (tRTW)", last_rd, cfg.t_rtw);
          last_wr = cyc;
          last_wr_bg[bg] = cyc;
        end
      end
      KPre, KPreAll: begin
        need("PRE after ACT (tRAS)", last_act, cfg.t_ras);
        need("PRE after RD (tRTP)", last_rd, cfg.t_rtp);
        need("PRE after WR (tWR)", last_wr, cfg.t_wr);
        need("PRE after REF (tRFC)", last_ref, cfg.t_rfc);
        need("PRE after MRS (tMOD)", last_mrs, cfg.t_mod);
        if (kind == KPre) begin
          bank_open[bank] = 1'b0;
        end else begin
          for (int b = 0; b < 16; b++) bank_open[b] = 1'b0;
        end
        last_pre = cyc;
      end
      KRef: begin
        if (!all_closed()) fail("REF with an open bank");
        if (wl_mode || mpr_mode || vref_mode) fail("REF in a training mode");
        need("REF after PRE (tRP)", last_pre, cfg.t_rp);
        need("REF after REF (tRFC)", last_ref, cfg.t_rfc);
        need("REF after MRS (tMOD)", last_mrs, cfg.t_mod);
        need("REF after RD (tRTP)", last_rd, cfg.t_rtp);
        need("REF after WR (tWR)", last_wr, cfg.t_wr);
        last_ref = cyc;
      end
      KMrs: begin
        if (!all_closed()) fail("MRS with an open bank");
        if (owned && cap_due.size() != 0) fail("MRS while a capture is outstanding");
        need("MRS after MRS (tMRD)", last_mrs, cfg.t_mrd);
        need("MRS after PRE (tRP)", last_pre, cfg.t_rp);
        need("MRS after REF (tRFC)", last_ref, cfg.t_rfc);
        need("MRS after RD (tRTP)", last_rd, cfg.t_rtp);
        need("MRS after WR (tWR)", last_wr, cfg.t_wr);
        need("MRS after leveling pulse (tWLO)", last_lvl, cfg.t_wlo);
        if (bank == 1) wl_mode = addr[7];
        if (bank == 3) mpr_mode = addr[2];
        if (bank == 6) vref_mode = addr[7];
        last_mrs = cyc;
      end
      KLvl: begin
        if (!wl_mode) fail("leveling pulse outside write-leveling mode");
        need("pulse after MRS (tWLMRD)", last_mrs, cfg.t_wlmrd);
        need("pulse after pulse (tWLO)", last_lvl, cfg.t_wlo);
        need("pulse after REF (tRFC)", last_ref, cfg.t_rfc);
        need("pulse after setting change (SETTLE)", last_set, cfg.settle);
        last_lvl = cyc;
      end
      default: ;
    endcase
    log_q.push_back('{cyc: cyc, kind: kind, bank: bank, addr: addr, owned: owned});
  endtask

  // DDR4 truth table, written here from the standard
  task automatic decode_phase(dfi_cmd_t pins, bit owned, output bit is_rd, output bit is_wr);
    logic [2:0] rcw;
    int bank;
    is_rd = 1'b0;
    is_wr = 1'b0;
    bank  = {pins.bg, pins.ba};
    rcw   = {pins.address[16], pins.address[15], pins.address[14]};
    if (owned && (pins.cke !== 1'b1 || pins.odt !== 1'b0 || pins.reset_n !== 1'b1)) begin
      fail("engine command with cke, odt or reset_n wrong");
    end
    if (!pins.act_n) begin
      check_cmd(KAct, bank, int'(pins.address), owned);
    end else begin
      case (rcw)
        3'b000: begin
          if (pins.bg[1]) fail("MRS with BG1 set");
          check_cmd(KMrs, {pins.bg[0], pins.ba}, int'(pins.address[13:0]), owned);
        end
        3'b001:  check_cmd(KRef, 0, 0, owned);
        3'b010:  check_cmd(pins.address[AddrAp] ? KPreAll : KPre, bank, 0, owned);
        3'b100, 3'b101: begin
          if (owned && (pins.address[AddrAp] || !pins.address[12] || pins.address[13] ||
                        pins.address[11] || pins.address[2:0] != '0)) begin
            fail("RD/WR address bits wrong");
          end
          is_rd = (rcw == 3'b101);
          is_wr = (rcw == 3'b100);
          check_cmd(is_rd ? KRd : KWr, bank, int'(pins.address[9:0]), owned);
        end
        default: fail($sformatf("unexpected command code %b", rcw));
      endcase
    end
  endtask

  always @(posedge clk) begin
    int ncmd;
    bit rd_now;
    bit wr_now;
    bit is_rd;
    bit is_wr;

    own_now = tb_own_q && phymstr_req && rst_n;

    // Command port mux
    if (!own_now && (phy_cmd !== mc_cmd)) fail("PHY side does not carry the controller's commands");

    if (rst_n) begin
      ncmd   = 0;
      rd_now = 1'b0;
      wr_now = 1'b0;
      for (int p = 0; p < NumPhases; p++) begin
        if (own_now && (p != int'(cfg.cmd_phase)) && (phy_cmd[p] !== DfiDeselect)) begin
          fail($sformatf("engine drives phase %0d off the command phase", p));
        end
        if (own_now && (phy_cmd[p].cs_n === 1'b1) && (phy_cmd[p] !== DfiDeselect)) begin
          fail("engine deselect phase is not the deselect pattern");
        end
        if (phy_cmd[p].cs_n === 1'b0) begin
          ncmd++;
          decode_phase(phy_cmd[p], own_now, is_rd, is_wr);
          rd_now |= is_rd;
          wr_now |= is_wr;
        end
      end
      if (ncmd > 1) fail("more than one command in a DFI cycle");
      if (wl_pulse) begin
        if (!own_now) fail("leveling pulse without ownership");
        if (ncmd != 0) fail("leveling pulse together with a command");
        check_cmd(KLvl, 0, 0, own_now);
      end

      // Descriptors and write data requests
      if (desc.valid) begin
        if (desc.kind == DescLevel && !wl_pulse) fail("level descriptor without a pulse");
        if (desc.kind inside {DescRead, DescMpr} && !rd_now) fail("read descriptor without a RD");
        if (desc.kind == DescWrite) fail("write descriptor");
      end
      if (own_now && rd_now && !desc.valid) fail("engine RD without a descriptor");
      if (wl_pulse && !(desc.valid && desc.kind == DescLevel)) fail("pulse without descriptor");
      if (own_now && (wr_now != wr_req_prev)) fail("wr_data_req does not lead the WR by one cycle");
      wr_req_prev = wr_data_req;
      if (code_change) last_set = cyc;

      // Events
      if (dfi_err) n_dfi_err++;
      if (win_err) n_win_err++;
      if (ref_err) n_ref_err++;
      if (ref_owed_evt) n_owed_evt++;
      if (skip) begin
        n_skip++;
        last_skip_kind = skip_kind;
      end
      if (win_done.valid) begin
        n_done++;
        last_done_cyc = cyc;
        if (win_done.granted) n_granted++;
        last_granted = win_done.granted;
      end
      if (win_len_valid) begin
        n_len++;
        last_len = win_len;
      end
      if (prev_req && !phymstr_req && !phyupd_req) begin
        req_fall_cyc = cyc;
        if (cap_due.size() != 0) fail("window released with a burst outstanding");
        if (prev_granted) need("stable codes before the request falls (SETTLE)", last_set, cfg.settle);
      end
      if (!set_ok && code_change) fail("code change outside a granted window");
      if (prev_frozen && !set_frozen && set_ok) fail("settings thawed inside the window");
      prev_granted = set_ok;
      prev_frozen  = set_frozen;
      if (err.valid) last_err_cyc = cyc;

      // Request rules seen from outside
      if ((phymstr_req || phyupd_req) && !prev_req && (phymstr_ack || phyupd_ack)) begin
        fail("request raised while an ack is high");
      end
      prev_req = phymstr_req || phyupd_req;
    end

    tb_own_q <= rst_n && phymstr_req && (phymstr_ack || tb_own_q);
    cyc <= cyc + 1;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cyc > Watchdog) begin
      $fatal(1, "watchdog: %0d cycles", cyc);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus tasks
  // ---------------------------------------------------------------------------

  // Ends at a falling edge, after the monitors have seen the rising one
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic send(dce_op_e op, int mr, int bank, int arg, bit from_edge = 1'b0);
    dce_req_t r;
    int waited;
    r.valid = 1'b1;
    r.op = op;
    r.mr = 3'(mr);
    r.bank = 4'(bank);
    r.arg = 18'(arg);
    @(negedge clk);
    if (from_edge) edge_req = r;
    else seq_req = r;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 5000) begin
        fail("request never accepted");
        break;
      end
    end while (!(from_edge ? edge_ready : seq_ready));
    @(negedge clk);
    seq_req.valid  = 1'b0;
    edge_req.valid = 1'b0;
  endtask

  task automatic request_window(win_kind_e kind, int bound);
    @(negedge clk);
    win_req = '{valid: 1'b1, kind: kind, bound: 16'(bound)};
    @(negedge clk);
    win_req.valid = 1'b0;
  endtask

  // Waits for win_done and returns granted
  task automatic wait_done(output bit granted, input int limit = 2000);
    int start;
    start = n_done;
    repeat (limit) begin
      @(negedge clk);
      if (n_done != start) begin
        granted = last_granted;
        return;
      end
    end
    fail("no win_done");
    granted = 1'b0;
  endtask

  task automatic open_training(int delay = 4);
    bit granted;
    ctl_delay = delay;
    ctl_never = 1'b0;
    request_window(WinTraining, 100);
    wait_done(granted);
    if (!granted) fail("training window not granted");
  endtask

  task automatic wait_release(int limit = 3000);
    repeat (limit) begin
      @(negedge clk);
      if (!phymstr_req && !phyupd_req) begin
        @(negedge clk);
        return;
      end
    end
    fail("window not released");
  endtask

  task automatic release_window();
    send(DceRelease, 0, 0, 0);
    wait_release();
  endtask

  task automatic pulse_err(err_class_e cls);
    @(negedge clk);
    err = '{valid: 1'b1, cls: cls};
    @(negedge clk);
    err = '0;
  endtask

  task automatic pulse_set_change();
    @(negedge clk);
    set_change = 1'b1;
    @(negedge clk);
    set_change = 1'b0;
  endtask

  task automatic ureg_read(logic [11:0] index, output logic [31:0] data);
    @(negedge clk);
    ureg_req = '{valid: 1'b1, write: 1'b0, addr: '{space: SpaceDce, index: index}, wdata: '0};
    @(negedge clk);
    ureg_req = '0;
    if (!ureg_rsp.valid) fail("no unit register response");
    data = ureg_rsp.rdata;
  endtask

  task automatic wait_idle(int limit = 3000);
    repeat (limit) begin
      @(posedge clk);
      if (dut.head.valid == 1'b0 && !dut.u_issue.s1_q.valid && !dut.u_issue.cmd_valid_q) return;
    end
    fail("queue did not drain");
  endtask

  function automatic int count(kind_e kind, bit owned_only = 1'b1);
    int n;
    n = 0;
    foreach (log_q[i]) if (log_q[i].kind == kind && (log_q[i].owned || !owned_only)) n++;
    return n;
  endfunction

  // Engine commands in issue order, as a string for compact checks
  function automatic string engine_seq();
    string s;
    string names[kind_e];
    names = '{
        KAct: "ACT",
        KPre: "PRE",
        KPreAll: "PREA",
        KRef: "REF",
        KMrs: "MRS",
        KRd: "RD",
        KWr: "WR",
        KLvl: "LVL"
    };
    s = "";
    foreach (log_q[i]) if (log_q[i].owned) s = {s, (s == "") ? "" : " ", names[log_q[i].kind]};
    return s;
  endfunction

  task automatic expect_seq(string want);
    string got;
    got = engine_seq();
    if (got != want) fail($sformatf("command order\n  got  %s\n  want %s", got, want));
  endtask

  task automatic do_reset(int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    tick(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start_test(string name);
    $display("[%0d] %s", cyc, name);
    tick(60);
    checker_clear();
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Single commands, explicit refresh, grant refresh after the controller's PREA
  task automatic test_commands();
    logic [31:0] data;
    int len_before;
    start_test("commands");
    ctl_prea_at_ack = 1'b1;
    ctl_act_after   = 1'b1;
    open_training(6);
    ctl_prea_at_ack = 1'b0;
    if (phymstr_type != 2'b11 || phymstr_state_sel != 1'b0 || phymstr_cs_state != 1'b1) begin
      fail("training request type or state fields");
    end
    if (!set_ok || win_kind != WinTraining || win_idle) fail("window status while granted");
    ureg_read(DceIdxWinKind, data);
    if (data != 32'(WinTraining)) fail("DceIdxWinKind");
    send(DceMrs, 0, 0, 'h0123);
    send(DceAct, 0, 5, 'h3ABC);
    send(DcePre, 0, 5, 0);
    send(DceAct, 0, 5, 'h1234);
    send(DceAct, 0, 5, 'h0042);
    send(DcePreAll, 0, 0, 0);
    send(DceRef, 0, 0, 0);
    send(DceMrs, 2, 0, 'h0008);
    wait_idle();
    len_before = n_len;
    release_window();
    tick(40);
    expect_seq("REF MRS ACT PRE ACT PRE ACT PREA REF MRS");
    foreach (log_q[i]) begin
      if (log_q[i].owned && log_q[i].kind == KMrs && log_q[i].bank == 2 && log_q[i].addr != 'h8) begin
        fail("MR2 value");
      end
    end
    if (count(KAct, 1'b0) != 4) fail("controller ACT after release not seen");
    if (n_len != len_before + 1) fail("no window length");
    if (last_len != int'(req_fall_cyc - last_done_cyc)) begin
      fail($sformatf("window length %0d, expected %0d", last_len, req_fall_cyc - last_done_cyc));
    end
    if (set_ok || win_kind != WinNone || !win_idle) fail("window status after release");
    ctl_act_after = 1'b0;
  endtask

  // 16 reads at full rate, writes, reads after writes, another bank group
  task automatic test_full_rate();
    longint rd_cyc[$];
    int first_count;
    int last_count;
    start_test("full rate groups");
    open_training();
    pulse_set_change();
    send(DceGrpRd, 0, 6, 16);
    send(DceGrpWr, 0, 6, 4);
    send(DceGrpRd, 0, 6, 2);
    send(DceGrpRd, 0, 9, 3);
    wait_idle();
    @(negedge clk);
    cfg.t_ccd_l = 4'd1;
    send(DceGrpMpr, 0, 6, 16);
    wait_idle();
    tick(20);
    cfg.t_ccd_l = 4'd2;
    expect_seq({"REF ACT", {16{" RD"}}, {4{" WR"}}, " RD RD ACT RD RD RD", {16{" RD"}}});
    foreach (log_q[i]) if (log_q[i].owned && log_q[i].kind == KRd) rd_cyc.push_back(log_q[i].cyc);
    for (int i = 1; i < 16; i++) begin
      if (rd_cyc[i] - rd_cyc[i-1] != 2) fail("read group not at full rate (tCCD_L 2)");
    end
    for (int i = 22; i < 37; i++) begin
      if (rd_cyc[i] - rd_cyc[i-1] != 1) fail("MPR group not at full rate (tCCD_L 1)");
    end
    release_window();
    tick(20);
    if (count(KPreAll) != 1) fail("no precharge before release");
  endtask

  // Burst k of a read or write group uses column 8 k, wrapping after 128
  // bursts; MPR reads stay at column 0
  task automatic test_columns();
    int counts[4] = '{5, 5, 3, 130};
    int n;
    int k;
    int col;
    int want;
    start_test("burst columns");
    open_training();
    send(DceGrpWr, 0, 5, counts[0]);
    send(DceGrpRd, 0, 5, counts[1]);
    send(DceGrpMpr, 0, 5, counts[2]);
    send(DceGrpRd, 0, 5, counts[3]);
    wait_idle();
    tick(20);
    expect_seq({"REF ACT", {5{" WR"}}, {5{" RD"}}, {3{" RD"}}, {130{" RD"}}});
    n = 0;
    k = 0;
    foreach (log_q[i]) begin
      if (!log_q[i].owned || !(log_q[i].kind inside {KRd, KWr})) continue;
      while (n < 4 && k >= counts[n]) begin
        n++;
        k = 0;
      end
      col = log_q[i].addr;
      want = (n == 2) ? 0 : 8 * (k % 128);
      if (col != want) fail($sformatf("group %0d burst %0d at column %0d, expected %0d", n, k, col, want));
      k++;
    end
    if (n != 3 || k != counts[3]) fail("column check did not see every burst");
    release_window();
  endtask

  // Descriptor flags, checked on their own monitor
  int desc_first = 0;
  int desc_last = 0;
  int desc_total = 0;
  int desc_level = 0;

  always @(posedge clk) begin
    if (rst_n && desc.valid) begin
      desc_total++;
      if (desc.first) desc_first++;
      if (desc.last) desc_last++;
      if (desc.kind == DescLevel) desc_level++;
    end
  end

  task automatic test_descriptors();
    int total;
    int first;
    int last;
    start_test("descriptors");
    total = desc_total;
    first = desc_first;
    last  = desc_last;
    open_training();
    send(DceGrpRd, 0, 1, 5);
    send(DceGrpRd, 0, 1, 1);
    send(DceGrpRd, 0, 1, 0);
    wait_idle();
    if (desc_total - total != 6 || desc_first - first != 2 || desc_last - last != 2) begin
      fail("descriptor count or first/last flags");
    end
    release_window();
  endtask

  // Write leveling with the hold set
  task automatic test_leveling();
    longint pulses[$];
    longint mrs_cyc;
    int level;
    start_test("leveling");
    level = desc_level;
    open_training();
    wait_idle();
    send(DceHoldSet, 0, 0, 0);
    send(DceMrs, 1, 0, 'h0080);
    pulse_set_change();
    send(DceGrpLvl, 0, 0, 6);
    send(DceMrs, 1, 0, 'h0000);
    send(DceHoldClr, 0, 0, 0);
    wait_idle();
    tick(20);
    expect_seq("REF MRS LVL LVL LVL LVL LVL LVL MRS");
    foreach (log_q[i]) begin
      if (log_q[i].kind == KLvl) pulses.push_back(log_q[i].cyc);
      if (log_q[i].kind == KMrs && log_q[i].addr == 'h80) mrs_cyc = log_q[i].cyc;
    end
    if (pulses[0] - mrs_cyc != cfg.t_wlmrd) fail("first pulse not at tWLMRD");
    for (int i = 1; i < 6; i++) if (pulses[i] - pulses[i-1] != cfg.t_wlo) fail("pulse spacing");
    if (desc_level - level != 6) fail("level descriptors");
    release_window();
  endtask

  // Refresh at grant and every tREFI, precharging first
  task automatic test_refresh();
    longint refs[$];
    start_test("refresh interval");
    open_training();
    tick(50);
    send(DceGrpRd, 0, 3, 2);
    tick(3 * int'(cfg.t_refi) + 20);
    foreach (log_q[i]) if (log_q[i].kind == KRef) refs.push_back(log_q[i].cyc);
    if (refs.size() != 4) fail($sformatf("%0d refreshes, expected 4", refs.size()));
    for (int i = 1; i < refs.size(); i++) begin
      if (refs[i] - refs[i-1] > cfg.t_refi + 12) fail("refresh interval over tREFI");
    end
    expect_seq("REF ACT RD RD PREA REF REF REF");

    // A refresh that falls due inside a group waits for its last burst
    log_q.delete();
    send(DceGrpRd, 0, 3, 250);
    wait_idle();
    tick(30);
    expect_seq({"ACT", {250{" RD"}}, " PREA REF"});
    release_window();
  endtask

  // A setting change holds the next burst for SETTLE cycles
  task automatic test_settle();
    longint set_cyc;
    longint rd_cyc;
    start_test("settle");
    @(negedge clk);
    cfg.settle = 4'd12;
    open_training();
    send(DceGrpRd, 0, 1, 1);
    wait_idle();
    tick(30);
    log_q.delete();
    @(negedge clk);
    set_change = 1'b1;
    seq_req = '{valid: 1'b1, op: DceGrpRd, mr: '0, bank: 4'd1, arg: 18'd2};
    @(posedge clk);
    set_cyc = cyc;
    @(negedge clk);
    set_change = 1'b0;
    seq_req.valid = 1'b0;
    wait_idle();
    tick(5);
    expect_seq("RD RD");
    rd_cyc = log_q[0].cyc;
    if (rd_cyc - set_cyc < 12) fail("burst inside SETTLE");
    cfg.settle = 4'd4;
    release_window();
  endtask

  // Hold, owed refreshes, event at the limit, payback ahead of later commands
  task automatic test_hold_payback();
    logic [31:0] data;
    logic [31:0] issued;
    longint refs[$];
    int evt;
    start_test("hold and payback");
    evt = n_owed_evt;
    open_training();
    wait_idle();
    tick(30);
    send(DceHoldSet, 0, 0, 0);
    tick(3 * int'(cfg.t_refi) + 10);
    if (count(KRef) != 1) fail("refresh during hold");
    if (n_owed_evt != evt + 1) fail("refresh-owed event");
    ureg_read(DceIdxOwed, data);
    if (data != 3) fail($sformatf("owed %0d, expected 3", data));
    ureg_read(DceIdxHold, data);
    if (data != 1) fail("hold not readable");
    ureg_read(DceIdxRefreshes, issued);
    send(DceHoldClr, 0, 0, 0);
    send(DceMrs, 2, 0, 'h10);
    send(DceGrpRd, 0, 4, 2);
    wait_idle();
    expect_seq("REF REF REF REF MRS ACT RD RD");
    foreach (log_q[i]) if (log_q[i].kind == KRef) refs.push_back(log_q[i].cyc);
    for (int i = 2; i < 4; i++) begin
      if (refs[i] - refs[i-1] != cfg.t_rfc) fail("payback not tRFC apart");
    end
    ureg_read(DceIdxOwed, data);
    if (data != 0) fail("owed after payback");
    ureg_read(DceIdxRefreshes, data);
    if (data != 32'(8'(issued + 32'd3))) begin
      fail($sformatf("refresh count went from %0d to %0d over 3 refreshes", issued, data));
    end
    release_window();
  endtask

  task automatic test_ninth_owed();
    int errs;
    start_test("ninth owed refresh");
    errs = n_ref_err;
    @(negedge clk);
    cfg.t_refi = 16'd60;
    open_training();
    wait_idle();
    send(DceHoldSet, 0, 0, 0);
    tick(8 * 60 + 20);
    if (n_ref_err != errs) fail("ref_err before the ninth");
    tick(60);
    if (n_ref_err != errs + 1) fail("no ref_err at the ninth owed refresh");
    send(DceHoldClr, 0, 0, 0);
    wait_idle();
    tick(8 * int'(cfg.t_rfc) + 20);
    if (count(KRef) < 9) fail("owed refreshes not paid");
    cfg.t_refi = 16'd400;
    release_window();
  endtask

  // The release waits behind the queued MR6 and every owed refresh
  task automatic test_release_order();
    longint mr6_cyc;
    longint fall_cyc;
    int werr;
    start_test("release ordering");
    ctl_act_after = 1'b1;
    open_training();
    wait_idle();
    tick(30);
    send(DceHoldSet, 0, 0, 0);
    send(DceMrs, 6, 0, 'h0095);
    tick(3 * int'(cfg.t_refi) + 10);
    send(DceMrs, 6, 0, 'h0015);
    send(DceHoldClr, 0, 0, 0);
    while (count(KRef) < 2) @(posedge clk);
    @(negedge clk);
    dirty = 1'b1;
    send(DceMrs, 6, 0, 'h0017);
    send(DceRelease, 0, 0, 0);
    werr = n_win_err;
    send(DceMrs, 6, 0, 'h0019);
    tick(2);
    if (n_win_err != werr + 1) fail("DRAM command behind a queued release not refused");
    tick(3 * int'(cfg.t_rfc));
    if (!phymstr_req) fail("released while dirty");
    @(negedge clk);
    dirty = 1'b0;
    wait_release();
    fall_cyc = cyc;
    tick(30);
    expect_seq("REF MRS MRS REF REF REF MRS");
    foreach (log_q[i]) if (log_q[i].owned && log_q[i].kind == KMrs) mr6_cyc = log_q[i].cyc;
    if (fall_cyc - mr6_cyc < cfg.t_mod) fail("released inside tMOD");
    if (count(KAct, 1'b0) != 1) fail("controller ACT after release");
    ctl_act_after = 1'b0;
  endtask

  // A release right behind an MRS: the controller's first possible command
  // cycle must already be clear of tMOD
  task automatic test_release_after_mrs();
    longint mrs_cyc;
    start_test("release right after MRS");
    open_training();
    wait_idle();
    tick(40);
    send(DceMrs, 2, 0, 'h20);
    send(DceRelease, 0, 0, 0);
    wait_release();
    foreach (log_q[i]) if (log_q[i].kind == KMrs) mrs_cyc = log_q[i].cyc;
    if (req_fall_cyc - mrs_cyc < cfg.t_mod) begin
      fail($sformatf("ownership ended %0d cycles after MRS", req_fall_cyc - mrs_cyc));
    end
  endtask

  // Setting writes from two cycles before to two after the release's push.
  // Earlier writes land and the release waits SETTLE after them; a write in
  // the push cycle or later is refused, and the release still goes out within
  // its bound.
  task automatic test_release_write_race();
    longint push_cyc;
    int landed;
    int refused;
    int settle;
    start_test("setting write around the release");
    for (int unsigned s_index = 0; s_index < 3; s_index++) begin
      settle = (s_index == 0) ? 1 : (s_index == 1) ? 4 : 8;
      for (int offset = -2; offset <= 2; offset++) begin
        @(negedge clk);
        cfg.settle = 4'(settle);
        open_training();
        wait_idle();
        tick(20);
        landed  = n_wr_landed;
        refused = n_wr_refused;
        for (int i = -2; i <= 2; i++) begin
          @(negedge clk);
          model_wr = (i == offset);
          seq_req = '{valid: (i == 0), op: DceRelease, mr: '0, bank: '0, arg: '0};
          if (i == 0) begin
            if (!seq_ready) fail("release not taken at once");
            push_cyc = cyc;
          end
          if ((i > 0) && !set_frozen && phymstr_req) fail("settings not frozen after the release");
        end
        @(negedge clk);
        model_wr = 1'b0;
        seq_req.valid = 1'b0;
        wait_release(40);
        if (req_fall_cyc - push_cyc > longint'(settle) + 12) begin
          fail($sformatf("release took %0d cycles (write at %0d, SETTLE %0d)",
                         req_fall_cyc - push_cyc, offset, settle));
        end
        if (offset < 0) begin
          if (n_wr_landed != landed + 1) fail($sformatf("write at %0d did not land", offset));
          if (req_fall_cyc - last_set < longint'(settle)) fail("release inside SETTLE");
        end else if (n_wr_refused != refused + 1) begin
          fail($sformatf("write at %0d not refused", offset));
        end
        if (set_frozen) fail("settings still frozen after the window");
      end
    end

    // The restore after an error counts as a code change
    open_training();
    wait_idle();
    tick(20);
    pulse_err(ErrWindow);
    set_change = 1'b1;
    seq_req = '{valid: 1'b1, op: DceRelease, mr: '0, bank: '0, arg: '0};
    @(negedge clk);
    set_change = 1'b0;
    seq_req.valid = 1'b0;
    wait_release(40);
    if (req_fall_cyc - last_set < longint'(cfg.settle)) fail("release inside SETTLE of a restore");
    cfg.settle = 4'd4;
  endtask

  // Release with the hold still set: the hold is cleared and the debt paid
  task automatic test_release_in_hold();
    start_test("release with the hold set");
    open_training();
    wait_idle();
    tick(30);
    send(DceHoldSet, 0, 0, 0);
    tick(2 * int'(cfg.t_refi) + 10);
    release_window();
    tick(10);
    expect_seq("REF REF REF");
  endtask

  // A release behind a refresh debt with T_RFC near T_REFI. Refreshes keep
  // falling due while the debt is paid, and the release goes out at the first
  // gap of tRFC with nothing owed. At T_RFC = T_REFI - 2 the gap closes to a
  // single cycle.
  task automatic release_long_rfc(int unsigned refi, int unsigned rfc, int unsigned owed);
    longint refs[$];
    int errs;
    logic [31:0] issued;
    logic [31:0] data;
    start_test($sformatf("release behind %0d owed refreshes at tREFI %0d and tRFC %0d", owed, refi,
                         rfc));
    errs = n_ref_err;
    ureg_read(DceIdxRefreshes, issued);
    @(negedge clk);
    cfg.t_refi = 16'(refi);
    cfg.t_rfc = 10'(rfc);
    open_training();
    wait_idle();
    send(DceHoldSet, 0, 0, 0);
    tick(int'(owed - 1) * int'(refi) + 10);
    send(DceRelease, 0, 0, 0);
    wait_release(200 * int'(refi));
    foreach (log_q[i]) if (log_q[i].owned && (log_q[i].kind == KRef)) refs.push_back(log_q[i].cyc);
    if (refs.size() <= owed) fail($sformatf("%0d refreshes for %0d owed", refs.size(), owed));
    for (int i = 1; i < refs.size(); i++) begin
      if (refs[i] - refs[i-1] < rfc) fail("refreshes closer than tRFC");
    end
    if (refs.size() != 0 && req_fall_cyc - refs[$] < rfc) fail("released inside tRFC");
    if (n_ref_err != errs) fail("refresh error during the payback");
    ureg_read(DceIdxRefreshes, data);
    if (data != 32'(8'(issued + 32'(refs.size())))) begin
      fail($sformatf("refresh count went from %0d to %0d over %0d refreshes", issued, data,
                     refs.size()));
    end
    $display("[%0d] %0d refreshes, released %0d cycles after the last", cyc, refs.size(),
             req_fall_cyc - refs[$]);
    @(negedge clk);
    cfg.t_refi = 16'd400;
    cfg.t_rfc = 10'd20;
  endtask

  // Error: unissued commands dropped, issued burst finishes, bus kept
  task automatic test_error_drop();
    int rds;
    longint err_cyc;
    start_test("error drop");
    @(negedge clk);
    cfg.t_ccd_l = 4'd1;
    open_training();
    send(DceGrpRd, 0, 2, 16);
    send(DceMrs, 2, 0, 'h10);
    send(DceGrpRd, 0, 2, 4);
    while (count(KRd) < 5) @(posedge clk);
    pulse_err(ErrCapture);
    err_cyc = cyc;
    tick(40);
    rds = count(KRd);
    if (rds >= 16) fail("group not stopped by the error");
    if (count(KMrs) != 0) fail("queued MRS survived the error");
    foreach (log_q[i])
      if (log_q[i].kind == KRd && log_q[i].cyc > last_err_cyc) fail("RD after error");
    if (!phymstr_req || !set_ok) fail("ownership lost at error");
    cfg.t_ccd_l = 4'd2;
    send(DceMrs, 2, 0, 'h10);
    wait_idle();
    release_window();
    tick(10);
    if (count(KMrs) != 1) fail("recovery MRS");
  endtask

  // Grant bound: withheld, granted in the last cycle, ack one cycle late
  task automatic test_bound();
    bit granted;
    longint rise;
    int skips;
    start_test("grant bound");
    skips = n_skip;
    ctl_never = 1'b1;
    request_window(WinTracking, 20);
    rise = cyc;
    wait_done(granted);
    if (granted) fail("granted without ack");
    if (n_skip != skips + 1 || last_skip_kind != WinTracking) fail("skip not reported");
    if (last_done_cyc - rise != 20) fail($sformatf("bound timing %0d", last_done_cyc - rise));
    tick(5);

    // Ack in the last cycle the request is up
    ctl_never = 1'b0;
    ctl_delay = 19;
    request_window(WinTracking, 20);
    wait_done(granted);
    if (!granted) fail("ack in the last bound cycle not taken");
    if (phymstr_type != 2'b00) fail("tracking type");
    release_window();
    tick(5);

    // Ack in the first cycle after the bound is ignored; the next request
    // waits for that ack to fall
    ctl_delay = 20;
    ctl_hold  = 12;
    request_window(WinTracking, 20);
    wait_done(granted);
    if (granted) fail("late ack granted");
    ctl_delay = 3;
    request_window(WinTraining, 60);
    tick(3);
    if (phymstr_req) fail("request raised while the late ack is high");
    wait_done(granted);
    if (!granted) fail("request after late ack");
    ctl_hold = 0;
    release_window();

    // Bound of zero
    skips = n_skip;
    request_window(WinTraining, 0);
    tick(3);
    if (n_skip != skips + 1 || phymstr_req) fail("bound zero");
  endtask

  // Error while the request is pending withdraws it
  task automatic test_withdraw();
    int done;
    start_test("withdraw on error");
    ctl_never = 1'b1;
    request_window(WinTraining, 100);
    tick(10);
    done = n_done;
    pulse_err(ErrSignature);
    tick(2);
    if (phymstr_req) fail("request not withdrawn");
    tick(120);
    if (n_done != done) fail("win_done after withdrawal");
    if (!win_idle) fail("not idle after withdrawal");
    ctl_never = 1'b0;
  endtask

  // Update window: settings only, controller keeps the bus
  task automatic test_update();
    bit granted;
    int werr;
    start_test("update window");
    ctl_delay = 3;
    request_window(WinUpdate, 30);
    wait_done(granted);
    if (!granted || !phyupd_req || phymstr_req) fail("update grant");
    if (phyupd_type != 2'b00 || win_kind != WinUpdate || !set_ok) fail("update status");
    werr = n_win_err;
    send(DceMrs, 0, 0, 'h1);
    tick(3);
    if (n_win_err != werr + 1) fail("DRAM command in an update window");
    @(negedge clk);
    test_cmd = {NumPhases{DfiDeselect}};
    test_cmd[1] = mc_pins(KRef, 0, 0);
    test_cmd_valid = 1'b1;
    tick(3);
    @(negedge clk);
    dirty = 1'b1;
    send(DceRelease, 0, 0, 0);
    tick(10);
    if (!phyupd_req) fail("update released while dirty");
    @(negedge clk);
    dirty = 1'b0;
    wait_release();
    tick(5);
    if (count(KMrs) != 0 || count(KRef, 1'b0) != 1) fail("update window commands");
  endtask

  // Controller commands while the block owns the bus
  task automatic test_dfi_err();
    int derr;
    start_test("controller violation");
    open_training();
    derr = n_dfi_err;
    @(negedge clk);
    test_cmd = {NumPhases{DfiDeselect}};
    test_cmd[2] = mc_pins(KAct, 0, 7);
    test_cmd_valid = 1'b1;
    tick(4);
    if (n_dfi_err != derr + 1) fail("dfi_err for one violating cycle");
    @(negedge clk);
    ctl_drop_early = 1'b1;
    tick(3);
    ctl_drop_early = 1'b0;
    if (n_dfi_err != derr + 2) fail("dfi_err for an early ack drop");
    if (!phymstr_req) fail("window dropped on controller error");
    release_window();
  endtask

  // DRAM commands without a window
  task automatic test_no_window();
    int werr;
    start_test("no window");
    werr = n_win_err;
    send(DceMrs, 0, 0, 'h1);
    send(DceGrpRd, 0, 0, 4);
    tick(5);
    if (n_win_err != werr + 2) fail("win_err without window");
    if (log_q.size() != 0) fail("command issued without window");
    send(DceHoldSet, 0, 0, 0);
    send(DceHoldClr, 0, 0, 0);
    send(DceRelease, 0, 0, 0);
    tick(5);
    if (n_win_err != werr + 2) fail("hold or release refused without window");
    @(negedge clk);
    ctl_never = 1'b1;
    request_window(WinTraining, 30);
    tick(2);
    request_window(WinTraining, 30);
    send(DceAct, 0, 1, 5);
    tick(3);
    if (n_win_err != werr + 4) fail("win_err for a pending window or second request");
    tick(40);
    ctl_never = 1'b0;
  endtask

  // Tracking: no refresh at grant; a halted sequencer still gets refreshes
  task automatic test_tracking();
    bit granted;
    start_test("tracking window");
    ctl_delay = 2;
    request_window(WinTracking, 40);
    wait_done(granted);
    if (!granted) fail("tracking grant");
    send(DceHoldSet, 0, 0, 0);
    send(DceMrs, 3, 0, 'h4);
    send(DceGrpMpr, 0, 2, 4);
    send(DceMrs, 3, 0, 'h0);
    send(DceHoldClr, 0, 0, 0);
    wait_idle();
    if (count(KRef) != 0) fail("refresh in a tracking window");
    tick(2 * int'(cfg.t_refi) + 20);
    if (count(KRef) != 2) fail($sformatf("%0d refreshes while halted", count(KRef)));
    release_window();
  endtask

  // Requests from the edge unit
  task automatic test_edge_port();
    start_test("edge port");
    open_training();
    @(negedge clk);
    edge_owner = 1'b1;
    tick(1);
    if (seq_ready) fail("sequencer ready while the edge unit owns the port");
    send(DceGrpRd, 0, 8, 3, 1'b1);
    wait_idle();
    @(negedge clk);
    edge_owner = 1'b0;
    release_window();
    expect_seq("REF ACT RD RD RD PREA");
  endtask

  // Other command phases
  task automatic test_phase();
    start_test("command phase");
    @(negedge clk);
    cfg.cmd_phase = 2'd3;
    open_training();
    send(DceGrpWr, 0, 0, 2);
    wait_idle();
    @(negedge clk);
    cfg.cmd_phase = 2'd0;
    send(DceGrpRd, 0, 0, 2);
    wait_idle();
    release_window();
    cfg.cmd_phase = 2'd1;
    expect_seq("REF ACT WR WR RD RD PREA");
  endtask

  // Block reset in the middle of a window, then a request in the first cycle
  task automatic test_reset();
    bit granted;
    start_test("reset in a window");
    open_training();
    send(DceGrpRd, 0, 0, 16);
    while (count(KRd) < 3) @(posedge clk);
    ctl_hold = 8;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (phymstr_req) fail("request up in reset");
    if (seq_ready || edge_ready) fail("ready in reset");
    test_cmd = {NumPhases{DfiDeselect}};
    test_cmd[0] = mc_pins(KRef, 0, 0);
    test_cmd_valid = 1'b1;
    tick(3);
    @(negedge clk);
    rst_n   = 1'b1;
    win_req = '{valid: 1'b1, kind: WinTraining, bound: 16'd100};
    seq_req = '{valid: 1'b1, op: DceHoldSet, mr: '0, bank: '0, arg: '0};
    @(negedge clk);
    win_req.valid = 1'b0;
    @(posedge clk);
    if (!seq_ready) fail("request not taken in the second cycle after reset");
    @(negedge clk);
    seq_req.valid = 1'b0;
    wait_done(granted);
    if (!granted) fail("grant after reset");
    ctl_hold = 0;
    checker_clear();
    send(DceHoldClr, 0, 0, 0);
    send(DceMrs, 2, 0, 'h0);
    wait_idle();
    release_window();
    expect_seq("REF MRS");
  endtask

  initial begin
    // A real falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    cfg = '0;
    cfg.t_rcd = 8'd5;
    cfg.t_rp = 8'd6;
    cfg.t_ras = 8'd12;
    cfg.t_rfc = 10'd20;
    cfg.t_refi = 16'd400;
    cfg.t_ccd_s = 4'd1;
    cfg.t_ccd_l = 4'd2;
    cfg.t_wtr_s = 6'd3;
    cfg.t_wtr_l = 6'd5;
    cfg.t_rtw = 6'd4;
    cfg.t_rtp = 6'd3;
    cfg.t_wr = 6'd7;
    cfg.t_mod = 6'd8;
    cfg.t_mrd = 6'd3;
    cfg.t_wlmrd = 6'd10;
    cfg.t_wlo = 6'd4;
    cfg.settle = 4'd4;
    cfg.cmd_phase = 2'd1;
    cfg.ref_owed_limit = 4'd3;
    cfg.capture_timeout = 8'd24;
    cfg.train_row = 17'h01234;
    cfg.train_bank = 4'd0;
    seq_req = '0;
    edge_req = '0;
    edge_owner = 1'b0;
    win_req = '0;
    phymstr_ack = 1'b0;
    phyupd_ack = 1'b0;
    mc_cmd = {NumPhases{DfiDeselect}};
    set_change = 1'b0;
    dirty = 1'b0;
    bursts_busy = 1'b0;
    err = '0;
    ureg_req = '0;
    checker_clear();
    #1 rst_n = 1'b0;

    do_reset();
    test_commands();
    test_full_rate();
    test_descriptors();
    test_columns();
    test_leveling();
    test_refresh();
    test_settle();
    test_hold_payback();
    test_ninth_owed();
    test_release_order();
    test_release_in_hold();
    test_release_after_mrs();
    test_release_write_race();
    release_long_rfc(800, 600, 6);
    release_long_rfc(64, 62, 4);
    test_error_drop();
    test_bound();
    test_withdraw();
    test_update();
    test_dfi_err();
    test_no_window();
    test_tracking();
    test_edge_port();
    test_phase();
    test_reset();
    tick(20);

    if (errors == 0) begin
      $display("TEST dce_unit PASSED");
    end else begin
      $display("TEST dce_unit FAILED with %0d errors", errors);
      $error("dce_unit failed");
    end
    $finish;
  end

endmodule
