// Command engine issue stage.
// Each cycle we pick at most one DDR4 command: an owed refresh (with a
// precharge-all first) when the hold is clear and no group is half issued,
// otherwise the next step of the queue head. A group opens its row if needed and
// then issues one burst per cycle as the timing gates allow. The decision is
// registered twice, so wr_data_req leads its WR by one cycle, and the second
// register drives the PHY side while the block owns the bus.

`include "cpt_assert.svh"

module cpt_dce_issue
  import cpt_pkg::*;
  import cpt_dce_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // The configuration also carries fields of other units
    /* verilator lint_off UNUSEDSIGNAL */
    input dce_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     own_i,
    input logic     granted_i,

    input  dce_req_t head_i,
    output logic     pop_o,

    input dce_gate_t                gate_i,
    input logic      [NumBanks-1:0] open_i,
    input logic      [NumBanks-1:0] train_row_i,
    input logic                     any_open_i,
    input logic                     hold_i,
    input logic                     owed_i,
    input logic                     bursts_busy_i,
    input logic                     dirty_i,
    input logic                     err_i,

    output dce_slot_t issue_o,
    output logic      issue_train_row_o,
    output logic      hold_set_o,
    output logic      hold_clr_o,
    output logic      ref_req_o,
    output logic      ref_done_o,
    output logic      release_o,

    output dfi_cmd_t [NumPhases-1:0] cmd_o,
    output logic                     cmd_valid_o,
    output desc_t                    desc_o,
    output logic                     wr_data_req_o,
    output logic                     wl_pulse_o,
    output logic                     pending_o
);

  // Group progress
  logic                      grp_busy_d;
  logic                      grp_busy_q;
  logic      [BurstCntW-1:0] grp_left_d;
  logic      [BurstCntW-1:0] grp_left_q;
  logic      [     ColW-1:0] grp_col_d;
  logic      [     ColW-1:0] grp_col_q;

  // Pipeline
  dce_slot_t                 slot;
  dce_slot_t                 s1_q;
  logic                      wr_req_q;
  dfi_cmd_t  [NumPhases-1:0] cmd_q;
  logic                      cmd_valid_q;
  desc_t                     desc_q;
  logic                      wl_pulse_q;
  logic                      desc_tail_q;
  logic                      s1_burst_drop;
  logic                      s1_burst;
  logic                      burst_q;

  // Decision terms
  dce_gate_t                 gate;
  logic                      go;
  logic                      burst;
  logic                      want_ref;
  logic                      in_flight;
  logic      [          1:0] head_bg;
  logic                      head_open;
  logic                      head_ready;
  logic      [BurstCntW-1:0] grp_count;
  logic                      grp_first;
  logic                      grp_last;
  logic      [       RowW:0] train_addr;
  logic      [     ColW-1:0] grp_col;
  logic                      release_ready;
  logic                      window_end_q;

  assign head_bg = head_i.bank[3:2];
  assign head_open = open_i[head_i.bank];
  assign head_ready = head_open && train_row_i[head_i.bank];
  assign grp_count = head_i.arg[BurstCntW-1:0];
  assign grp_first = !grp_busy_q;
  assign grp_last = grp_busy_q ? (grp_left_q == BurstCntW'(1)) : (grp_count == BurstCntW'(1));
  assign train_addr = {1'b0, cfg_i.train_row};
  assign grp_col = grp_first ? '0 : grp_col_q;

  // Reads and leveling pulses whose descriptor has not reached the capture
  // interlock yet count as outstanding
  assign in_flight = bursts_busy_i || (s1_q.valid && s1_q.desc.valid) ||
                     (cmd_valid_q && desc_q.valid) || desc_tail_q;

  // A burst decided but not yet on the bus holds off setting writes, which
  // would otherwise land between its SETTLE check and its issue. Other
  // commands do not look at SETTLE and let the writes through.
  assign s1_burst = s1_q.valid && (s1_q.cmd inside {CmdRd, CmdWr, CmdLvl});
  assign pending_o = s1_burst || burst_q || desc_tail_q;

  assign want_ref = own_i && owed_i && !hold_i && !grp_busy_q;

  // The timing gates must have been open for one cycle more than they ask,
  // because a controller command can reach the PHY side in the first cycle
  // after ownership ends, one cycle sooner than an engine command decided in
  // the release cycle. The other conditions need no margin.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_end_q <= 1'b0;
    end else begin
      window_end_q <= gate.window_end;
    end
  end

  assign release_ready = head_i.valid && (head_i.op == DceRelease) && granted_i && !hold_i &&
                         !any_open_i && !want_ref && gate.window_end && window_end_q &&
                         !s1_q.valid && !cmd_valid_q && !in_flight && !dirty_i && !err_i;

  // Commands start only on an owned bus; the release gate also serves updates
  always_comb begin
    gate = gate_i;
    if (!own_i) begin
      gate.act = 1'b0;
      gate.pre = 1'b0;
      gate.refresh = 1'b0;
      gate.mrs = 1'b0;
      gate.level = 1'b0;
      gate.rd = '0;
      gate.wr = '0;
    end
  end

  always_comb begin
    slot = '0;
    slot.cmd = CmdRef;
    go = 1'b0;
    burst = 1'b0;
    pop_o = 1'b0;
    hold_set_o = 1'b0;
    hold_clr_o = 1'b0;
    ref_req_o = 1'b0;
    release_o = 1'b0;
    issue_train_row_o = 1'b0;

    if (err_i) begin
      // Nothing new starts in the error cycle
    end else if (want_ref) begin
      // Refresh, precharging first
      if (any_open_i) begin
        slot.cmd = CmdPreAll;
        go = gate.pre;
      end else begin
        slot.cmd = CmdRef;
        go = gate.refresh;
      end
    end else if (head_i.valid) begin
      slot.bank = head_i.bank;
      case (head_i.op)
        DceHoldSet: begin
          hold_set_o = 1'b1;
          pop_o = 1'b1;
        end
        DceHoldClr: begin
          hold_clr_o = 1'b1;
          pop_o = 1'b1;
        end
        DceRef: begin
          ref_req_o = 1'b1;
          pop_o = 1'b1;
        end
        DceMrs: begin
          if (any_open_i) begin
            slot.cmd = CmdPreAll;
            go = gate.pre;
          end else begin
            slot.cmd = CmdMrs;
            slot.bank = {1'b0, head_i.mr};
            slot.addr = {4'b0, head_i.arg[13:0]};
            go = gate.mrs && !in_flight;
            pop_o = go;
          end
        end
        DceAct: begin
          if (head_open) begin
            slot.cmd = CmdPre;
            go = gate.pre;
          end else begin
            slot.cmd = CmdAct;
            slot.addr = head_i.arg;
            issue_train_row_o = (head_i.arg == train_addr);
            go = gate.act;
            pop_o = go;
          end
        end
        DcePre: begin
          slot.cmd = CmdPre;
          go = gate.pre;
          pop_o = go;
        end
        DcePreAll: begin
          slot.cmd = CmdPreAll;
          go = gate.pre;
          pop_o = go;
        end
        DceGrpRd, DceGrpWr: begin
          if (grp_count == '0) begin
            pop_o = 1'b1;
          end else if (head_ready) begin
            burst = 1'b1;
            slot.addr = 18'({grp_col, 3'b000});
            if (head_i.op == DceGrpRd) begin
              slot.cmd = CmdRd;
              slot.desc = '{valid: 1'b1, kind: DescRead, first: grp_first, last: grp_last};
              go = gate.rd[head_bg] && gate.settle;
            end else begin
              slot.cmd = CmdWr;
              go = gate.wr[head_bg] && gate.settle;
            end
          end else if (head_open) begin
            slot.cmd = CmdPre;
            go = gate.pre;
          end else begin
            slot.cmd = CmdAct;
            slot.addr = train_addr;
            issue_train_row_o = 1'b1;
            go = gate.act;
          end
        end
        DceGrpMpr: begin
          if (grp_count == '0) begin
            pop_o = 1'b1;
          end else begin
            burst = 1'b1;
            slot.cmd = CmdRd;
            slot.desc = '{valid: 1'b1, kind: DescMpr, first: grp_first, last: grp_last};
            go = gate.rd[head_bg] && gate.settle;
          end
        end
        DceGrpLvl: begin
          if (grp_count == '0) begin
            pop_o = 1'b1;
          end else begin
            burst = 1'b1;
            slot.cmd = CmdLvl;
            slot.bank = '0;
            slot.desc = '{valid: 1'b1, kind: DescLevel, first: grp_first, last: grp_last};
            go = gate.level && gate.settle;
          end
        end
        DceRelease: begin
          // Releasing clears the hold so that owed refreshes are paid first
          if (!granted_i) begin
            pop_o = 1'b1;
          end else if (hold_i) begin
            hold_clr_o = 1'b1;
          end else if (any_open_i) begin
            slot.cmd = CmdPreAll;
            go = gate.pre;
          end else if (release_ready) begin
            release_o = 1'b1;
            pop_o = 1'b1;
          end
        end
        default: begin
          pop_o = 1'b1;
        end
      endcase
      if (burst) begin
        pop_o = go && grp_last;
      end
    end

    slot.valid = go && own_i;
    slot.desc.valid = slot.desc.valid && slot.valid;
  end

  assign issue_o = slot;
  assign ref_done_o = slot.valid && (slot.cmd == CmdRef) && want_ref;

  // Group progress. Burst k of a group goes to column 8 k, so the read-back
  // of a group finds each burst where its write put it; a group of more than
  // 128 bursts wraps to column 0.
  always_comb begin
    grp_busy_d = grp_busy_q;
    grp_left_d = grp_left_q;
    grp_col_d  = grp_col_q;
    if (err_i) begin
      grp_busy_d = 1'b0;
    end else if (burst && slot.valid) begin
      grp_busy_d = !grp_last;
      grp_left_d = grp_busy_q ? grp_left_q - 1'b1 : grp_count - 1'b1;
      grp_col_d  = grp_col + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_busy_q <= 1'b0;
      grp_left_q <= '0;
      grp_col_q  <= '0;
    end else begin
      grp_busy_q <= grp_busy_d;
      grp_left_q <= grp_left_d;
      grp_col_q  <= grp_col_d;
    end
  end

  // An error drops a read or leveling pulse that has not reached the bus, so
  // pattern and compare sees no descriptor after the error cycle
  assign s1_burst_drop = err_i && s1_q.desc.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      burst_q <= 1'b0;
      wr_req_q <= 1'b0;
      cmd_q <= {NumPhases{DfiDeselect}};
      cmd_valid_q <= 1'b0;
      desc_q <= '0;
      wl_pulse_q <= 1'b0;
      desc_tail_q <= 1'b0;
    end else begin
      s1_q <= slot;
      wr_req_q <= slot.valid && (slot.cmd == CmdWr);
      cmd_valid_q <= s1_q.valid && !s1_burst_drop;
      burst_q <= s1_burst && !s1_burst_drop;
      desc_q <= s1_burst_drop ? '0 : s1_q.desc;
      wl_pulse_q <= s1_q.valid && (s1_q.cmd == CmdLvl) && !s1_burst_drop;
      desc_tail_q <= desc_q.valid;
      for (int unsigned p = 0; p < NumPhases; p++) begin
        if (s1_q.valid && !s1_burst_drop && (s1_q.cmd != CmdLvl) &&
            (cfg_i.cmd_phase == p[1:0])) begin
          cmd_q[p] <= encode_cmd(s1_q.cmd, s1_q.bank, s1_q.addr);
        end else begin
          cmd_q[p] <= DfiDeselect;
        end
      end
    end
  end

  assign cmd_o = cmd_q;
  assign cmd_valid_o = cmd_valid_q;
  assign desc_o = desc_q;
  assign wr_data_req_o = wr_req_q;
  assign wl_pulse_o = wl_pulse_q;

  // Engine commands only while owning, one per DFI cycle, none refused by the hold
  logic [NumPhases-1:0] phase_sel;

  always_comb begin
    for (int unsigned p = 0; p < NumPhases; p++) begin
      phase_sel[p] = !cmd_q[p].cs_n;
    end
  end

  `CPT_ASSERT(IssueOnlyOwned, slot.valid |-> own_i)
  `CPT_ASSERT(CommandOnlyOwned, cmd_valid_q |-> own_i)
  `CPT_ASSERT(OneCommandPerCycle, $onehot0(phase_sel))
  `CPT_ASSERT(NoRefreshInHold, slot.valid && (slot.cmd == CmdRef) |-> !hold_i)
  `CPT_ASSERT(PopOnlyValid, pop_o |-> head_i.valid)
  `CPT_ASSERT(DescOnlyBursts, desc_q.valid |-> cmd_valid_q)
  `CPT_COVER(FullRateBurst,
             slot.valid && burst && grp_busy_q && s1_q.valid && (s1_q.cmd == slot.cmd))

endmodule
