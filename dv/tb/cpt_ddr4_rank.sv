// DDR4 rank: truth table decode, command timing, mode registers, banks and the
// training-row array. The PHY model moves burst data through load_burst and store_burst.
// With ZqCalibration set, ZQCL and ZQCS are timed and checked instead of being
// errors, because the scheduler issues them.

module cpt_ddr4_rank
  import cpt_pkg::*;
  import cpt_dv_pkg::*;
#(
  parameter int unsigned NumBits = MaxBits,
  parameter bit          ZqCalibration = 1'b0
) (
  input  logic                              clk_i,
  input  dfi_cmd_t [NumPhases-1:0]          cmd_i,
  input  logic                              block_owns_i,
  input  logic                              wl_pulse_i,
  output logic                              wl_mode_o,
  output logic                              mpr_mode_o,
  output logic                              vref_train_o
);

  ddr_timing_t timing = default_timing();
  bit          verbose = 1'b0;
  bit          check_refresh_interval = 1'b1;

  int unsigned errors = 0;
  int unsigned timing_errors = 0;
  int unsigned state_errors = 0;
  int unsigned ref_in_wl = 0;
  int unsigned ref_in_mpr = 0;
  int unsigned ref_in_vref = 0;
  int unsigned ref_interval_errors = 0;
  int unsigned refreshes = 0;
  int unsigned counts[ddr_cmd_e];
  int unsigned wl_pulses = 0;
  int unsigned max_ref_gap_owned = 0;
  int unsigned max_ref_gap = 0;
  int unsigned block_refreshes = 0;
  int unsigned zq_short = 0;
  int unsigned zq_long = 0;
  int unsigned t_zqcs = 32;
  int unsigned t_zqcl = 128;
  int unsigned longest_mode[3] = '{0, 0, 0};
  int unsigned mode_entries[3] = '{0, 0, 0};
  longint      mode_since[3] = '{0, 0, 0};
  bit          mode_q[3] = '{1'b0, 1'b0, 1'b0};
  int unsigned block_mrs_log[$];
  longint      cycle = 0;

  localparam longint Never = -1000000;

  logic [13:0] mr [8];
  bit          mr_written [8];
  int     open_row[NumBanks];
  longint t_act[NumBanks];
  longint t_pre[NumBanks];
  longint t_rd[NumBanks];
  longint t_wr[NumBanks];
  longint t_rdwr_bg[4];
  longint t_wr_bg[4];
  longint t_prea;
  longint t_ref;
  longint t_ref_interval;
  longint t_mrs;
  longint t_zq;
  bit     zq_was_long;
  longint t_wl_enter;
  longint t_rdwr;
  longint t_rd_any;
  longint t_wr_any;
  bit     ref_gap_flagged;

  // Training array: one burst per bank, row and column
  logic [BurstBeats*NumBits-1:0] array_mem[longint];

  logic [7:0] mpr_page0[4];

  initial begin
    for (int k = 0; k < 8; k++) begin
      mr[k] = '0;
      mr_written[k] = 1'b0;
    end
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
    t_ref_interval = 0;
    t_mrs = Never;
    t_zq = Never;
    zq_was_long = 1'b0;
    t_wl_enter = Never;
    t_rdwr = Never;
    t_rd_any = Never;
    t_wr_any = Never;
    ref_gap_flagged = 1'b0;
    mpr_page0[0] = 8'b0101_0101;
    mpr_page0[1] = 8'b0011_0011;
    mpr_page0[2] = 8'b0000_1111;
    mpr_page0[3] = 8'b0000_0000;
  end

  assign wl_mode_o = mr[1][7];
  assign mpr_mode_o = mr[3][2];
  assign vref_train_o = mr[6][7];

  function automatic void fail(string kind, string msg);
    errors++;
    if (kind == "timing") timing_errors++;
    else state_errors++;
    $error("[rank] cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void need(bit ok, string what, longint gap, int unsigned limit, string cmd);
    if (!ok) fail("timing", $sformatf("%s %0d cycles after the last %s, limit %0d", cmd, gap, what, limit));
  endfunction

  function automatic longint array_key(int bank, int row, int col);
    return (longint'(bank) << 32) | (longint'(row) << 12) | longint'(col);
  endfunction

  function automatic bit all_idle();
    for (int b = 0; b < NumBanks; b++) if (open_row[b] >= 0) return 1'b0;
    return 1'b1;
  endfunction

  // Ground truth and test access
  function automatic logic [BurstBeats*NumBits-1:0] peek(int bank, int row, int col);
    longint key = array_key(bank, row, col);
    if (array_mem.exists(key)) return array_mem[key];
    return '0;
  endfunction

  function automatic void poke(int bank, int row, int col, logic [BurstBeats*NumBits-1:0] data);
    array_mem[array_key(bank, row, col)] = data;
  endfunction

  function automatic void set_mpr(int index, logic [7:0] value);
    mpr_page0[index] = value;
  endfunction

  // MPR page 0 in serial format: beat k carries bit 7-k on every DQ
  function automatic logic [BurstBeats-1:0][NumBits-1:0] mpr_burst(int location);
    logic [BurstBeats-1:0][NumBits-1:0] burst;
    for (int k = 0; k < BurstBeats; k++) burst[k] = {NumBits{mpr_page0[location][7-k]}};
    return burst;
  endfunction

  // Timing and state checks of one decoded command in cycle now
  function automatic void check_cmd(ddr_op_t op, longint now);
    int b = op.bank;
    int g = op.bg;
    string name = cmd_name(op.cmd);
    if (op.cmd != CmdDes && op.cmd != CmdNop) begin
      need(now - t_ref >= timing.t_rfc, "REF", now - t_ref, timing.t_rfc, name);
      if (ZqCalibration) begin
        if (zq_was_long) need(now - t_zq >= t_zqcl, "ZQCL", now - t_zq, t_zqcl, name);
        else need(now - t_zq >= t_zqcs, "ZQCS", now - t_zq, t_zqcs, name);
      end
    end
    if (op.cmd inside {CmdAct, CmdRd, CmdWr, CmdPre, CmdPreAll, CmdRef} ||
        (ZqCalibration && op.cmd == CmdZq)) begin
      need(now - t_mrs >= timing.t_mod, "MRS (tMOD)", now - t_mrs, timing.t_mod, name);
    end
    case (op.cmd)
      CmdAct: begin
        if (open_row[b] >= 0) fail("state", $sformatf("ACT to open bank %0d", b));
        need(now - t_pre[b] >= timing.t_rp, "PRE", now - t_pre[b], timing.t_rp, name);
        need(now - t_prea >= timing.t_rp, "PREA", now - t_prea, timing.t_rp, name);
        if (mr[3][2]) fail("state", "ACT in MPR mode");
      end
      CmdRd: begin
        if (mr[3][2]) begin
          if (!all_idle()) fail("state", "MPR read with a bank open");
        end else begin
          if (open_row[b] < 0) fail("state", $sformatf("RD to closed bank %0d", b));
          need(now - t_act[b] >= timing.t_rcd, "ACT (tRCD)", now - t_act[b], timing.t_rcd, name);
        end
        need(now - t_rdwr_bg[g] >= timing.t_ccd_l, "RD/WR same group (tCCD_L)", now - t_rdwr_bg[g],
             timing.t_ccd_l, name);
        need(now - t_rdwr >= timing.t_ccd_s, "RD/WR (tCCD_S)", now - t_rdwr, timing.t_ccd_s, name);
        need(now - t_wr_bg[g] >= timing.t_wtr_l, "WR same group (tWTR_L)", now - t_wr_bg[g],
             timing.t_wtr_l, name);
        need(now - t_wr_any >= timing.t_wtr_s, "WR (tWTR_S)", now - t_wr_any, timing.t_wtr_s, name);
      end
      CmdWr: begin
        if (mr[3][2]) fail("state", "WR in MPR mode");
        if (open_row[b] < 0) fail("state", $sformatf("WR to closed bank %0d", b));
        need(now - t_act[b] >= timing.t_rcd, "ACT (tRCD)", now - t_act[b], timing.t_rcd, name);
        need(now - t_rdwr_bg[g] >= timing.t_ccd_l, "RD/WR same group (tCCD_L)", now - t_rdwr_bg[g],
             timing.t_ccd_l, name);
        need(now - t_rdwr >= timing.t_ccd_s, "RD/WR (tCCD_S)", now - t_rdwr, timing.t_ccd_s, name);
        need(now - t_rd_any >= timing.t_rtw, "RD (tRTW)", now - t_rd_any, timing.t_rtw, name);
      end
      CmdPre, CmdPreAll: begin
        for (int k = 0; k < NumBanks; k++) begin
          if ((op.cmd == CmdPreAll || k == b) && open_row[k] >= 0) begin
            need(now - t_act[k] >= timing.t_ras, "ACT (tRAS)", now - t_act[k], timing.t_ras, name);
            need(now - t_rd[k] >= timing.t_rtp, "RD (tRTP)", now - t_rd[k], timing.t_rtp, name);
            need(now - t_wr[k] >= timing.t_wr, "WR (tWR)", now - t_wr[k], timing.t_wr, name);
          end
        end
      end
      CmdRef: begin
        if (!all_idle()) fail("state", "REF with a bank open");
        need(now - t_prea >= timing.t_rp, "PREA", now - t_prea, timing.t_rp, name);
        for (int k = 0; k < NumBanks; k++) begin
          need(now - t_pre[k] >= timing.t_rp, "PRE", now - t_pre[k], timing.t_rp, name);
        end
        if (mr[1][7]) begin
          ref_in_wl++;
          fail("state", "REF in write-leveling mode");
        end
        if (mr[3][2]) begin
          ref_in_mpr++;
          fail("state", "REF in MPR mode");
        end
        if (mr[6][7]) begin
          ref_in_vref++;
          fail("state", "REF in VrefDQ training mode");
        end
      end
      CmdMrs: begin
        if (!all_idle()) fail("state", "MRS with a bank open");
        need(now - t_mrs >= timing.t_mrd, "MRS (tMRD)", now - t_mrs, timing.t_mrd, name);
        need(now - t_prea >= timing.t_rp, "PREA", now - t_prea, timing.t_rp, name);
        for (int k = 0; k < NumBanks; k++) begin
          need(now - t_pre[k] >= timing.t_rp, "PRE", now - t_pre[k], timing.t_rp, name);
        end
      end
      CmdZq: begin
        if (!ZqCalibration) begin
          fail("state", $sformatf("unexpected command %s", name));
        end else begin
          if (!all_idle()) fail("state", "ZQ calibration with a bank open");
          if (mr[3][2] || mr[1][7] || mr[6][7]) fail("state", "ZQ calibration in a training mode");
          need(now - t_prea >= timing.t_rp, "PREA", now - t_prea, timing.t_rp, name);
          for (int k = 0; k < NumBanks; k++) begin
            need(now - t_pre[k] >= timing.t_rp, "PRE", now - t_pre[k], timing.t_rp, name);
          end
        end
      end
      CmdRfu: fail("state", $sformatf("unexpected command %s", name));
      default: ;
    endcase
  endfunction

  function automatic void apply_cmd(ddr_op_t op, longint now);
    int b = op.bank;
    int g = op.bg;
    case (op.cmd)
      CmdAct: begin
        open_row[b] = op.row;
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
        refreshes++;
        if (block_owns_i) block_refreshes++;
        if (verbose) $display("[rank] cycle %0d: REF by the %s", now, block_owns_i ? "block" : "controller");
        if (t_ref != Never && now - t_ref > max_ref_gap) max_ref_gap = int'(now - t_ref);
        t_ref = now;
        t_ref_interval = now;
        ref_gap_flagged = 1'b0;
      end
      CmdMrs: begin
        if (op.mr == 1 && op.value[7] && !mr[1][7]) t_wl_enter = now;
        if (block_owns_i) block_mrs_log.push_back((op.mr << 16) | op.value[13:0]);
        mr[op.mr] = op.value[13:0];
        mr_written[op.mr] = 1'b1;
        t_mrs = now;
        if (verbose) $display("[rank] cycle %0d: MR%0d = 0x%04h", now, op.mr, op.value);
      end
      CmdZq: if (ZqCalibration) begin
        t_zq = now;
        zq_was_long = op.ap;
        if (op.ap) zq_long++;
        else zq_short++;
      end
      default: ;
    endcase
    if (counts.exists(op.cmd)) counts[op.cmd]++;
    else counts[op.cmd] = 1;
  endfunction

  // Burst data of a RD or WR to the open row of a bank
  function automatic logic [BurstBeats-1:0][NumBits-1:0] load_burst(int bank, int col);
    if (mr[3][2]) return mpr_burst(bank & 3);
    return peek(bank, (open_row[bank] < 0) ? 0 : open_row[bank], col);
  endfunction

  function automatic void store_burst(int bank, int col, logic [BurstBeats-1:0][NumBits-1:0] data);
    array_mem[array_key(bank, (open_row[bank] < 0) ? 0 : open_row[bank], col)] = data;
  endfunction

  always @(posedge clk_i) begin
    longint now;
    now = cycle;
    for (int p = 0; p < NumPhases; p++) begin
      ddr_op_t op;
      op = decode(cmd_i[p]);
      if (op.cmd == CmdDes || op.cmd == CmdNop) continue;
      check_cmd(op, now);
      apply_cmd(op, now);
    end

    // Longest stay in each mode that forbids refresh: 0 leveling, 1 MPR, 2 VrefDQ training
    begin
      bit mode_now[3];
      mode_now = '{mr[1][7], mr[3][2], mr[6][7]};
      for (int k = 0; k < 3; k++) begin
        if (mode_now[k] && !mode_q[k]) begin
          mode_since[k] = now;
          mode_entries[k]++;
        end
        if (mode_now[k] && now - mode_since[k] > longest_mode[k]) longest_mode[k] = int'(now - mode_since[k]);
        mode_q[k] = mode_now[k];
      end
    end

    // Leveling pulses need write-leveling mode and tWLMRD after entering it
    if (wl_pulse_i === 1'b1) begin
      wl_pulses++;
      if (!mr[1][7]) fail("state", "leveling pulse outside write-leveling mode");
      else if (now - t_wl_enter < timing.t_wlmrd) begin
        fail("timing", $sformatf("leveling pulse %0d cycles after entering leveling, tWLMRD %0d",
                                 now - t_wl_enter, timing.t_wlmrd));
      end
    end

    // Refresh interval while the block owns the bus
    if (block_owns_i) begin
      if (now - t_ref_interval > max_ref_gap_owned) max_ref_gap_owned = int'(now - t_ref_interval);
      if (check_refresh_interval && now - t_ref_interval > 9 * longint'(timing.t_refi) && !ref_gap_flagged) begin
        ref_gap_flagged = 1'b1;
        ref_interval_errors++;
        fail("state", $sformatf("no refresh for %0d cycles while the block owns the bus, 9 tREFI = %0d",
                                now - t_ref_interval, 9 * timing.t_refi));
      end
    end
    cycle <= cycle + 1;
  end

endmodule
