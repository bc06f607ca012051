// Command engine timing counters.
// Every counter starts at the command that governs it and counts the programmed
// DFI cycles down, so a gate flag is a flop and the issue decision only ANDs
// them. Each counter has one source and one value, so a reload can never
// shorten a wait that is still running. The one exception is tRP, which loads
// a shorter value at the grant, when no engine wait can be running.

`include "cpt_assert.svh"

module cpt_dce_timing
  import cpt_pkg::*;
  import cpt_dce_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    // The configuration also carries fields of other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  dce_cfg_t        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            issue_i,
    input  dce_cmd_e        issue_cmd_i,
    input  logic      [1:0] issue_bg_i,
    input  logic            grant_i,
    input  logic            set_change_i,
    output dce_gate_t       gate_o
);

  logic       is_act;
  logic       is_pre;
  logic       is_ref;
  logic       is_mrs;
  logic       is_rd;
  logic       is_wr;
  logic       is_lvl;
  logic [1:0] issue_bg;

  assign is_act = issue_i && (issue_cmd_i == CmdAct);
  assign is_pre = issue_i && (issue_cmd_i inside {CmdPre, CmdPreAll});
  assign is_ref = issue_i && (issue_cmd_i == CmdRef);
  assign is_mrs = issue_i && (issue_cmd_i == CmdMrs);
  assign is_rd = issue_i && (issue_cmd_i == CmdRd);
  assign is_wr = issue_i && (issue_cmd_i == CmdWr);
  assign is_lvl = issue_i && (issue_cmd_i == CmdLvl);
  assign issue_bg = issue_bg_i;

  // From ACT
  logic act_rcd_done;
  logic act_ras_done;

  // ACT to ACT also waits tRCD, which stands in for tRRD and tFAW
  cpt_dce_timer #(
      .Width(8)
  ) u_act_rcd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_act),
      .value_i(cfg_i.t_rcd),
      .done_o (act_rcd_done)
  );

  cpt_dce_timer #(
      .Width(8)
  ) u_act_ras (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_act),
      .value_i(cfg_i.t_ras),
      .done_o (act_ras_done)
  );

  // From RD
  logic [NumBankGroups-1:0] rd_ccd_l_done;
  logic                     rd_ccd_s_done;
  logic                     rd_rtw_done;
  logic                     rd_rtp_done;

  // From WR
  logic [NumBankGroups-1:0] wr_ccd_l_done;
  logic                     wr_ccd_s_done;
  logic [NumBankGroups-1:0] wr_wtr_l_done;
  logic                     wr_wtr_s_done;
  logic                     wr_wr_done;

  for (genvar g = 0; g < NumBankGroups; g++) begin : g_group
    cpt_dce_timer #(
        .Width(4)
    ) u_rd_ccd_l (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .load_i (is_rd && (issue_bg == g)),
        .value_i(cfg_i.t_ccd_l),
        .done_o (rd_ccd_l_done[g])
    );

    cpt_dce_timer #(
        .Width(4)
    ) u_wr_ccd_l (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .load_i (is_wr && (issue_bg == g)),
        .value_i(cfg_i.t_ccd_l),
        .done_o (wr_ccd_l_done[g])
    );

    cpt_dce_timer #(
        .Width(6)
    ) u_wr_wtr_l (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .load_i (is_wr && (issue_bg == g)),
        .value_i(cfg_i.t_wtr_l),
        .done_o (wr_wtr_l_done[g])
    );
  end

  cpt_dce_timer #(
      .Width(4)
  ) u_rd_ccd_s (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_rd),
      .value_i(cfg_i.t_ccd_s),
      .done_o (rd_ccd_s_done)
  );

  cpt_dce_timer #(
      .Width(6)
  ) u_rd_rtw (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_rd),
      .value_i(cfg_i.t_rtw),
      .done_o (rd_rtw_done)
  );

  cpt_dce_timer #(
      .Width(6)
  ) u_rd_rtp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_rd),
      .value_i(cfg_i.t_rtp),
      .done_o (rd_rtp_done)
  );

  cpt_dce_timer #(
      .Width(4)
  ) u_wr_ccd_s (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_wr),
      .value_i(cfg_i.t_ccd_s),
      .done_o (wr_ccd_s_done)
  );

  cpt_dce_timer #(
      .Width(6)
  ) u_wr_wtr_s (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_wr),
      .value_i(cfg_i.t_wtr_s),
      .done_o (wr_wtr_s_done)
  );

  cpt_dce_timer #(
      .Width(6)
  ) u_wr_wr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_wr),
      .value_i(cfg_i.t_wr),
      .done_o (wr_wr_done)
  );

  // From PRE and PREA. The grant counts as a precharge-all, because the
  // controller's last command before its ack may be exactly that. Its PREA
  // can be on the bus in the ack cycle, one cycle before the grant pulse, and
  // our next command reaches the bus IssueDelay cycles after its decision, so
  // the grant waits that much less.
  localparam int unsigned GrantLead = IssueDelay + 1;

  logic       pre_rp_done;
  logic [7:0] grant_rp;
  logic [7:0] rp_value;

  assign grant_rp = (cfg_i.t_rp > 8'(GrantLead)) ? cfg_i.t_rp - 8'(GrantLead) : '0;
  assign rp_value = grant_i ? grant_rp : cfg_i.t_rp;

  cpt_dce_timer #(
      .Width(8)
  ) u_pre_rp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_pre || grant_i),
      .value_i(rp_value),
      .done_o (pre_rp_done)
  );

  // From REF
  logic ref_rfc_done;

  cpt_dce_timer #(
      .Width(10)
  ) u_ref_rfc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_ref),
      .value_i(cfg_i.t_rfc),
      .done_o (ref_rfc_done)
  );

  // From MRS
  logic mrs_mrd_done;
  logic mrs_mod_done;
  logic mrs_wlmrd_done;

  cpt_dce_timer #(
      .Width(6)
  ) u_mrs_mrd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_mrs),
      .value_i(cfg_i.t_mrd),
      .done_o (mrs_mrd_done)
  );

  cpt_dce_timer #(
      .Width(6)
  ) u_mrs_mod (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_mrs),
      .value_i(cfg_i.t_mod),
      .done_o (mrs_mod_done)
  );

  cpt_dce_timer #(
      .Width(6)
  ) u_mrs_wlmrd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_mrs),
      .value_i(cfg_i.t_wlmrd),
      .done_o (mrs_wlmrd_done)
  );

  // From a leveling pulse
  logic lvl_wlo_done;

  cpt_dce_timer #(
      .Width(6)
  ) u_lvl_wlo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (is_lvl),
      .value_i(cfg_i.t_wlo),
      .done_o (lvl_wlo_done)
  );

  // From a setting change. set_change comes in the first cycle of the new
  // codes, and a burst reaches the bus IssueDelay cycles after its decision,
  // so the counter runs that much shorter than SETTLE. The release waits one
  // cycle more, which gives the controller's first command its full SETTLE.
  logic       settle_done;
  logic [3:0] settle_wait;

  assign settle_wait = (cfg_i.settle > 4'(IssueDelay)) ? cfg_i.settle - 4'(IssueDelay) : '0;

  cpt_dce_timer #(
      .Width(4)
  ) u_settle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (set_change_i),
      .value_i(settle_wait),
      .done_o (settle_done)
  );

  // Gates per class of next command
  logic common_done;

  assign common_done = ref_rfc_done && mrs_mod_done;

  always_comb begin
    gate_o.act = common_done && act_rcd_done && pre_rp_done;
    gate_o.pre = common_done && act_ras_done && rd_rtp_done && wr_wr_done;
    gate_o.refresh = common_done && pre_rp_done && rd_rtp_done && wr_wr_done;
    gate_o.mrs = ref_rfc_done && mrs_mrd_done && pre_rp_done && rd_rtp_done && wr_wr_done &&
                 lvl_wlo_done;
    gate_o.level = common_done && mrs_wlmrd_done && lvl_wlo_done;
    for (int unsigned g = 0; g < NumBankGroups; g++) begin
      gate_o.rd[g] = common_done && act_rcd_done && rd_ccd_l_done[g] && rd_ccd_s_done &&
                     wr_wtr_l_done[g] && wr_wtr_s_done;
      gate_o.wr[g] = common_done && act_rcd_done && wr_ccd_l_done[g] && wr_ccd_s_done &&
                     rd_rtw_done;
    end
    gate_o.settle = settle_done;

    // A setting change seen this cycle reaches the settle counter only in the next
    gate_o.window_end = common_done && pre_rp_done && mrs_mrd_done && wr_wr_done &&
                        rd_rtp_done && (&wr_wtr_l_done) && wr_wtr_s_done && lvl_wlo_done &&
                        settle_done && !set_change_i;
  end

  `CPT_ASSERT(NoCommandAtGrant, grant_i |-> !issue_i)
  `CPT_ASSERT(OneCommandAtATime, $onehot0({is_act, is_pre, is_ref, is_mrs, is_rd, is_wr, is_lvl}))

endmodule
