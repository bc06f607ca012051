// Bank table and DRAM timers
//
// We keep the open row of every bank and one down-counter per timing rule.
// An issue loads its counter with T-1 (or keeps a larger remainder), so the
// counter reads 0 in the first cycle the next command may go. The ok outputs
// are flops loaded from the next counter values: ok in cycle t means legal in
// t+1 given every command issued through t-1, which is a counter at 1 or 0.

module cpt_mcs_bank
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    input row_cmd_t row_issue_i,
    input col_cmd_t col_issue_i,
    input logic     banks_closed_i,

    output logic [NumBanks-1:0] bank_open_o,
    output row_t [NumBanks-1:0] bank_row_o,
    output logic                bank_unknown_o,
    output logic                any_open_o,
    output logic [NumBanks-1:0] act_ok_o,
    output logic [NumBanks-1:0] pre_ok_o,
    output logic [NumBanks-1:0] rd_ok_o,
    output logic [NumBanks-1:0] wr_ok_o,
    output logic [NumBanks-1:0] bank_idle_o,
    output logic                faw_last_o,
    output logic                prea_ok_o,
    output logic                ref_ok_o,
    output logic                mrs_ok_o,
    output logic                zq_ok_o,
    output logic                quiet_o
);

  `include "cpt_mcs_assert.svh"

  // Every timing register fits in 7 bits except T_RFC and T_ZQCL
  localparam int unsigned TimerW = 7;
  localparam int unsigned LongTimerW = 10;
  localparam int unsigned AgeW = 8;
  localparam int unsigned FawDepth = 4;
  localparam int unsigned GroupW = 2;

  typedef logic [TimerW-1:0] timer_t;
  typedef logic [LongTimerW-1:0] long_timer_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic [GroupW-1:0] group_t;

  // ---------------------------------------------------------------------------
  // Commands of this cycle
  // ---------------------------------------------------------------------------

  logic   issue_act;
  logic   issue_pre;
  logic   issue_prea;
  logic   issue_ref;
  logic   issue_mrs;
  logic   issue_zqcs;
  logic   issue_zqcl;
  logic   issue_rd;
  logic   issue_wr;
  group_t row_group;
  group_t col_group;

  assign issue_act  = row_issue_i.valid && row_issue_i.cmd == CmdAct;
  assign issue_pre  = row_issue_i.valid && row_issue_i.cmd == CmdPre;
  assign issue_prea = row_issue_i.valid && row_issue_i.cmd == CmdPrea;
  assign issue_ref  = row_issue_i.valid && row_issue_i.cmd == CmdRef;
  assign issue_mrs  = row_issue_i.valid && row_issue_i.cmd == CmdMrs;
  assign issue_zqcs = row_issue_i.valid && row_issue_i.cmd == CmdZqcs;
  assign issue_zqcl = row_issue_i.valid && row_issue_i.cmd == CmdZqcl;
  assign issue_rd   = col_issue_i.valid && !col_issue_i.write;
  assign issue_wr   = col_issue_i.valid && col_issue_i.write;
  assign row_group  = row_issue_i.bank[BankW-1-:GroupW];
  assign col_group  = col_issue_i.bank[BankW-1-:GroupW];

  // The bank unit reads the timings and the command kinds only
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, col_issue_i};

  // ---------------------------------------------------------------------------
  // Bank table
  // ---------------------------------------------------------------------------

  logic [NumBanks-1:0] open_q;
  logic [NumBanks-1:0] open_d;
  row_t [NumBanks-1:0] row_q;
  logic                unknown_q;
  logic                unknown_d;

  // The window's all-closed mark describes the state before this cycle's
  // commands, so an ACT in the same cycle still opens its bank
  always_comb begin
    open_d = banks_closed_i ? '0 : open_q;
    if (issue_prea) open_d = '0;
    if (issue_act) open_d[row_issue_i.bank] = 1'b1;
    if (issue_pre) open_d[row_issue_i.bank] = 1'b0;
  end

  assign unknown_d = unknown_q && !issue_prea && !banks_closed_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      row_q     <= '0;
      unknown_q <= 1'b1;
    end else begin
      open_q    <= open_d;
      unknown_q <= unknown_d;
      if (issue_act) row_q[row_issue_i.bank] <= row_issue_i.arg[RowW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-bank timers
  // ---------------------------------------------------------------------------

  // Timers load at an issue with the larger of their remainder and the new
  // limit. The issue arrives late in the cycle from the picker's stage 2, so
  // every candidate next value, and whether it would allow a command in the
  // next cycle, is formed from the registers alone, and the issue only
  // selects among them.

  // Count down by one
  function automatic timer_t dec(timer_t count);
    return (count == '0) ? '0 : count - timer_t'(1);
  endfunction

  // Remainder after a load with this limit
  function automatic timer_t after_load(timer_t count, timer_t limit);
    timer_t start;
    start = (limit == '0) ? '0 : limit - timer_t'(1);
    return (start > dec(count)) ? start : dec(count);
  endfunction

  // A counter at 1 in cycle t+1 reaches 0 in t+2, so the command is legal
  // then: the counter now at 2 or less, and a limit just loaded of 2 or less
  function automatic logic soon_dec(timer_t count);
    return count <= timer_t'(2);
  endfunction

  function automatic logic short_limit(timer_t limit);
    return limit <= timer_t'(2);
  endfunction

  // The same two steps for the refresh and ZQ timer
  function automatic long_timer_t long_dec(long_timer_t count);
    return (count == '0) ? '0 : count - long_timer_t'(1);
  endfunction

  function automatic long_timer_t long_after_load(long_timer_t count, long_timer_t limit);
    long_timer_t start;
    start = (limit == '0) ? '0 : limit - long_timer_t'(1);
    return (start > long_dec(count)) ? start : long_dec(count);
  endfunction

  // act: tRC from ACT, tRP from PRE or PREA
  // pre: tRAS from ACT, tRTP from RD, tWR from WR
  // rcd: tRCD from ACT to a column command
  timer_t [NumBanks-1:0] act_timer_q;
  timer_t [NumBanks-1:0] act_timer_d;
  timer_t [NumBanks-1:0] pre_timer_q;
  timer_t [NumBanks-1:0] pre_timer_d;
  timer_t [NumBanks-1:0] rcd_timer_q;
  timer_t [NumBanks-1:0] rcd_timer_d;
  age_t   [NumBanks-1:0] age_q;
  age_t   [NumBanks-1:0] age_d;
  logic   [NumBanks-1:0] act_soon_d;
  logic   [NumBanks-1:0] pre_soon_d;
  logic   [NumBanks-1:0] rcd_soon_d;
  logic   [NumBanks-1:0] idle_d;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_timer
    logic act_here;
    logic pre_here;
    logic rd_here;
    logic wr_here;
    logic touch;
    age_t age_up;

    assign act_here = issue_act && row_issue_i.bank == bank_t'(bank);
    assign pre_here = (issue_pre && row_issue_i.bank == bank_t'(bank)) || issue_prea;
    assign rd_here  = issue_rd && col_issue_i.bank == bank_t'(bank);
    assign wr_here  = issue_wr && col_issue_i.bank == bank_t'(bank);
    assign touch    = act_here || rd_here || wr_here;

    always_comb begin
      act_timer_d[bank] = dec(act_timer_q[bank]);
      if (act_here) act_timer_d[bank] = after_load(act_timer_q[bank], timer_t'(cfg_i.t_rc));
      if (pre_here) act_timer_d[bank] = after_load(act_timer_q[bank], timer_t'(cfg_i.t_rp));

      pre_timer_d[bank] = dec(pre_timer_q[bank]);
      if (act_here) pre_timer_d[bank] = after_load(pre_timer_q[bank], timer_t'(cfg_i.t_ras));
      if (rd_here) pre_timer_d[bank] = after_load(pre_timer_q[bank], timer_t'(cfg_i.t_rtp));
      if (wr_here) pre_timer_d[bank] = after_load(pre_timer_q[bank], timer_t'(cfg_i.t_wr));

      rcd_timer_d[bank] = act_here ? after_load(rcd_timer_q[bank], timer_t'(cfg_i.t_rcd))
                                   : dec(rcd_timer_q[bank]);
    end

    assign act_soon_d[bank] = soon_dec(act_timer_q[bank])
                            && !(act_here && !short_limit(timer_t'(cfg_i.t_rc)))
                            && !(pre_here && !short_limit(timer_t'(cfg_i.t_rp)));
    assign pre_soon_d[bank] = soon_dec(pre_timer_q[bank])
                            && !(act_here && !short_limit(timer_t'(cfg_i.t_ras)))
                            && !(rd_here && !short_limit(timer_t'(cfg_i.t_rtp)))
                            && !(wr_here && !short_limit(timer_t'(cfg_i.t_wr)));
    assign rcd_soon_d[bank] = soon_dec(rcd_timer_q[bank])
                            && !(act_here && !short_limit(timer_t'(cfg_i.t_rcd)));

    // Cycles since the last ACT or column command, saturating
    assign age_up = (age_q[bank] == '1) ? age_q[bank] : age_q[bank] + age_t'(1);
    assign age_d[bank] = touch ? age_t'(1) : age_up;
    assign idle_d[bank] = open_d[bank] && (touch ? age_t'(1) >= cfg_i.page_idle
                                                 : age_up >= cfg_i.page_idle);
  end

  // ---------------------------------------------------------------------------
  // Rank timers
  // ---------------------------------------------------------------------------

  // rd and wr per bank group: tCCD_S/L, tWTR_S/L and tRTW to the next
  // column command into that group
  timer_t [NumBankGroups-1:0] rd_timer_q;
  timer_t [NumBankGroups-1:0] rd_timer_d;
  timer_t [NumBankGroups-1:0] wr_timer_q;
  timer_t [NumBankGroups-1:0] wr_timer_d;
  timer_t [NumBankGroups-1:0] rrd_l_timer_q;
  timer_t [NumBankGroups-1:0] rrd_l_timer_d;
  logic   [NumBankGroups-1:0] rd_soon_d;
  logic   [NumBankGroups-1:0] wr_soon_d;
  logic   [NumBankGroups-1:0] rrd_l_soon_d;

  for (genvar group = 0; group < NumBankGroups; group++) begin : g_group_timer
    logic   same_group;
    logic   act_group;
    timer_t rd_limit;
    timer_t wr_limit;

    timer_t rd_after_wtr_l;
    timer_t rd_after_wtr_s;
    timer_t rd_after_ccd_l;
    timer_t rd_after_ccd_s;
    timer_t wr_after_ccd_l;
    timer_t wr_after_ccd_s;
    timer_t wr_after_rtw;

    assign same_group = col_group == group_t'(group);
    assign act_group  = issue_act && row_group == group_t'(group);

    // Every load the column command can make, formed ahead of it
    assign rd_after_wtr_l = after_load(rd_timer_q[group], timer_t'(cfg_i.t_wtr_l));
    assign rd_after_wtr_s = after_load(rd_timer_q[group], timer_t'(cfg_i.t_wtr_s));
    assign rd_after_ccd_l = after_load(rd_timer_q[group], timer_t'(cfg_i.t_ccd_l));
    assign rd_after_ccd_s = after_load(rd_timer_q[group], timer_t'(cfg_i.t_ccd_s));
    assign wr_after_ccd_l = after_load(wr_timer_q[group], timer_t'(cfg_i.t_ccd_l));
    assign wr_after_ccd_s = after_load(wr_timer_q[group], timer_t'(cfg_i.t_ccd_s));
    assign wr_after_rtw   = after_load(wr_timer_q[group], timer_t'(cfg_i.t_rtw));

    // The limits are chosen by the kind and group of the column command
    always_comb begin
      if (issue_wr) begin
        rd_limit = same_group ? timer_t'(cfg_i.t_wtr_l) : timer_t'(cfg_i.t_wtr_s);
        wr_limit = same_group ? timer_t'(cfg_i.t_ccd_l) : timer_t'(cfg_i.t_ccd_s);
      end else begin
        rd_limit = same_group ? timer_t'(cfg_i.t_ccd_l) : timer_t'(cfg_i.t_ccd_s);
        wr_limit = timer_t'(cfg_i.t_rtw);
      end
      rd_timer_d[group] = dec(rd_timer_q[group]);
      wr_timer_d[group] = dec(wr_timer_q[group]);
      if (col_issue_i.valid) begin
        if (issue_wr) begin
          rd_timer_d[group] = same_group ? rd_after_wtr_l : rd_after_wtr_s;
          wr_timer_d[group] = same_group ? wr_after_ccd_l : wr_after_ccd_s;
        end else begin
          rd_timer_d[group] = same_group ? rd_after_ccd_l : rd_after_ccd_s;
          wr_timer_d[group] = wr_after_rtw;
        end
      end
      rrd_l_timer_d[group] = act_group ? after_load(rrd_l_timer_q[group], timer_t'(cfg_i.t_rrd_l))
                                       : dec(rrd_l_timer_q[group]);
    end

    assign rd_soon_d[group] = soon_dec(rd_timer_q[group]) && !(col_issue_i.valid && !short_limit(rd_limit));
    assign wr_soon_d[group] = soon_dec(wr_timer_q[group]) && !(col_issue_i.valid && !short_limit(wr_limit));
    assign rrd_l_soon_d[group] = soon_dec(rrd_l_timer_q[group])
                               && !(act_group && !short_limit(timer_t'(cfg_i.t_rrd_l)));
  end

  // Four-activate window: the last four ACTs, newest first
  timer_t [FawDepth-1:0] faw_timer_q;
  timer_t [FawDepth-1:0] faw_timer_d;
  logic                  faw_oldest_soon_d;
  logic                  faw_third_soon_d;

  always_comb begin
    for (int unsigned slot = 0; slot < FawDepth; slot++) begin
      faw_timer_d[slot] = dec(faw_timer_q[slot]);
    end
    if (issue_act) begin
      for (int unsigned slot = FawDepth - 1; slot > 0; slot--) begin
        faw_timer_d[slot] = dec(faw_timer_q[slot-1]);
      end
      faw_timer_d[0] = after_load('0, timer_t'(cfg_i.t_faw));
    end
  end

  assign faw_oldest_soon_d = issue_act ? soon_dec(faw_timer_q[FawDepth-2])
                                       : soon_dec(faw_timer_q[FawDepth-1]);
  assign faw_third_soon_d = issue_act ? soon_dec(faw_timer_q[FawDepth-3])
                                      : soon_dec(faw_timer_q[FawDepth-2]);

  timer_t      rrd_s_timer_q;
  timer_t      rrd_s_timer_d;
  timer_t      rp_timer_q;
  timer_t      rp_timer_d;
  timer_t      mod_timer_q;
  timer_t      mod_timer_d;
  timer_t      mrd_timer_q;
  timer_t      mrd_timer_d;
  long_timer_t dead_timer_q;
  long_timer_t dead_timer_d;
  logic        rrd_s_soon_d;
  logic        rp_soon_d;
  logic        mod_soon_d;
  logic        mrd_soon_d;
  logic        dead_soon_d;
  long_timer_t dead_after_ref;
  long_timer_t dead_after_zqcs;
  long_timer_t dead_after_zqcl;

  assign dead_after_ref  = long_after_load(dead_timer_q, long_timer_t'(cfg_i.t_rfc));
  assign dead_after_zqcs = long_after_load(dead_timer_q, long_timer_t'(cfg_i.t_zqcs));
  assign dead_after_zqcl = long_after_load(dead_timer_q, long_timer_t'(cfg_i.t_zqcl));

  always_comb begin
    rrd_s_timer_d = issue_act ? after_load(rrd_s_timer_q, timer_t'(cfg_i.t_rrd_s)) : dec(rrd_s_timer_q);
    rp_timer_d = (issue_pre || issue_prea) ? after_load(rp_timer_q, timer_t'(cfg_i.t_rp))
                                           : dec(rp_timer_q);
    mod_timer_d = issue_mrs ? after_load(mod_timer_q, timer_t'(cfg_i.t_mod)) : dec(mod_timer_q);
    mrd_timer_d = issue_mrs ? after_load(mrd_timer_q, timer_t'(cfg_i.t_mrd)) : dec(mrd_timer_q);

    // REF and ZQ block every command
    dead_timer_d = long_dec(dead_timer_q);
    if (issue_ref) dead_timer_d = dead_after_ref;
    if (issue_zqcs) dead_timer_d = dead_after_zqcs;
    if (issue_zqcl) dead_timer_d = dead_after_zqcl;
  end

  assign rrd_s_soon_d = soon_dec(rrd_s_timer_q) && !(issue_act && !short_limit(timer_t'(cfg_i.t_rrd_s)));
  assign rp_soon_d = soon_dec(rp_timer_q) && !((issue_pre || issue_prea) && !short_limit(timer_t'(cfg_i.t_rp)));
  assign mod_soon_d = soon_dec(mod_timer_q) && !(issue_mrs && !short_limit(timer_t'(cfg_i.t_mod)));
  assign mrd_soon_d = soon_dec(mrd_timer_q) && !(issue_mrs && !short_limit(timer_t'(cfg_i.t_mrd)));
  assign dead_soon_d = dead_timer_q <= long_timer_t'(2)
                     && !(issue_ref && cfg_i.t_rfc > 10'd2)
                     && !(issue_zqcs && cfg_i.t_zqcs > 7'd2)
                     && !(issue_zqcl && cfg_i.t_zqcl > 10'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_timer_q   <= '0;
      pre_timer_q   <= '0;
      rcd_timer_q   <= '0;
      age_q         <= '0;
      rd_timer_q    <= '0;
      wr_timer_q    <= '0;
      rrd_l_timer_q <= '0;
      faw_timer_q   <= '0;
      rrd_s_timer_q <= '0;
      rp_timer_q    <= '0;
      mod_timer_q   <= '0;
      mrd_timer_q   <= '0;
      dead_timer_q  <= '0;
    end else begin
      act_timer_q   <= act_timer_d;
      pre_timer_q   <= pre_timer_d;
      rcd_timer_q   <= rcd_timer_d;
      age_q         <= age_d;
      rd_timer_q    <= rd_timer_d;
      wr_timer_q    <= wr_timer_d;
      rrd_l_timer_q <= rrd_l_timer_d;
      faw_timer_q   <= faw_timer_d;
      rrd_s_timer_q <= rrd_s_timer_d;
      rp_timer_q    <= rp_timer_d;
      mod_timer_q   <= mod_timer_d;
      mrd_timer_q   <= mrd_timer_d;
      dead_timer_q  <= dead_timer_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready flags for the next cycle
  // ---------------------------------------------------------------------------

  logic                     all_closed_d;
  logic                     rank_act_d;
  logic                     rank_busy_d;
  logic [     NumBanks-1:0] act_ok_d;
  logic [     NumBanks-1:0] pre_ok_d;
  logic [     NumBanks-1:0] rd_ok_d;
  logic [     NumBanks-1:0] wr_ok_d;
  logic [     NumBanks-1:0] prea_bank_d;
  logic [     NumBanks-1:0] bank_quiet_d;
  logic [NumBankGroups-1:0] group_quiet_d;
  logic                     prea_ok_d;
  logic                     ref_ok_d;
  logic                     mrs_ok_d;
  logic                     zq_ok_d;
  logic                     quiet_d;
  logic                     faw_last_d;

  assign all_closed_d = open_d == '0;

  // Nothing from REF, ZQ or MRS still pending
  assign rank_busy_d  = !(dead_soon_d && mod_soon_d);
  assign rank_act_d   = !rank_busy_d && rrd_s_soon_d && faw_oldest_soon_d;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_ok
    localparam group_t Group = group_t'(bank / BanksPerGroup);

    assign act_ok_d[bank] = !open_d[bank] && !unknown_d && rank_act_d && act_soon_d[bank]
                          && rrd_l_soon_d[Group];
    assign pre_ok_d[bank] = open_d[bank] && !rank_busy_d && pre_soon_d[bank];
    assign rd_ok_d[bank] = open_d[bank] && rcd_soon_d[bank] && rd_soon_d[Group];
    assign wr_ok_d[bank] = open_d[bank] && rcd_soon_d[bank] && wr_soon_d[Group];
    assign prea_bank_d[bank] = !open_d[bank] || pre_soon_d[bank];
    assign bank_quiet_d[bank] = act_soon_d[bank] && pre_soon_d[bank] && rcd_soon_d[bank];
  end

  for (genvar group = 0; group < NumBankGroups; group++) begin : g_group_ok
    assign group_quiet_d[group] = rd_soon_d[group] && wr_soon_d[group] && rrd_l_soon_d[group];
  end

  assign prea_ok_d = !rank_busy_d && (&prea_bank_d);
  assign ref_ok_d = all_closed_d && !unknown_d && !rank_busy_d && rp_soon_d;
  assign zq_ok_d = ref_ok_d;
  assign mrs_ok_d = all_closed_d && !unknown_d && rp_soon_d && mrd_soon_d && dead_soon_d;

  // The PHY may start with any command, so every timer must have run out
  assign quiet_d = all_closed_d && !rank_busy_d && rp_soon_d && mrd_soon_d && rrd_s_soon_d
                 && faw_oldest_soon_d && (&bank_quiet_d) && (&group_quiet_d);

  // An ACT in this cycle would make the third newest the fourth in the window
  assign faw_last_d = !faw_third_soon_d;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_ok_o    <= '0;
      pre_ok_o    <= '0;
      rd_ok_o     <= '0;
      wr_ok_o     <= '0;
      bank_idle_o <= '0;
      any_open_o  <= 1'b0;
      faw_last_o  <= 1'b0;
      prea_ok_o   <= 1'b0;
      ref_ok_o    <= 1'b0;
      mrs_ok_o    <= 1'b0;
      zq_ok_o     <= 1'b0;
      quiet_o     <= 1'b0;
    end else begin
      act_ok_o    <= act_ok_d;
      pre_ok_o    <= pre_ok_d;
      rd_ok_o     <= rd_ok_d;
      wr_ok_o     <= wr_ok_d;
      bank_idle_o <= idle_d;
      any_open_o  <= !all_closed_d;
      faw_last_o  <= faw_last_d;
      prea_ok_o   <= prea_ok_d;
      ref_ok_o    <= ref_ok_d;
      mrs_ok_o    <= mrs_ok_d;
      zq_ok_o     <= zq_ok_d;
      quiet_o     <= quiet_d;
    end
  end

  assign bank_open_o    = open_q;
  assign bank_row_o     = row_q;
  assign bank_unknown_o = unknown_q;

  // ---------------------------------------------------------------------------
  // Assertions on the picker's commands
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Exact legality in this cycle: every counter of the rule at 0
  logic                rank_free;
  logic                all_closed;
  logic [NumBanks-1:0] prea_bank_free;

  assign rank_free  = dead_timer_q == '0 && mod_timer_q == '0;
  assign all_closed = open_q == '0;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_prea_free
    assign prea_bank_free[bank] = !open_q[bank] || pre_timer_q[bank] == '0;
  end

  `CPT_MCS_ASSERT(
      RowCmdKnown,
      !row_issue_i.valid || row_issue_i.cmd inside {CmdAct, CmdPre, CmdPrea, CmdRef, CmdMrs, CmdZqcs, CmdZqcl})
  `CPT_MCS_ASSERT(ActToClosedBank, !issue_act || (!open_q[row_issue_i.bank] && !unknown_q))
  `CPT_MCS_ASSERT(
      ActTiming,
      !issue_act || (act_timer_q[row_issue_i.bank] == '0 && rrd_s_timer_q == '0 && rrd_l_timer_q[row_group] == '0 && faw_timer_q[FawDepth-1] == '0 && rank_free))
  `CPT_MCS_ASSERT(PreToOpenBank, !issue_pre || open_q[row_issue_i.bank])
  `CPT_MCS_ASSERT(PreTiming, !issue_pre || (pre_timer_q[row_issue_i.bank] == '0 && rank_free))
  `CPT_MCS_ASSERT(PreaTiming, !issue_prea || (rank_free && (&prea_bank_free)))
  `CPT_MCS_ASSERT(
      RefZqBanksClosed,
      !(issue_ref || issue_zqcs || issue_zqcl) || (all_closed && !unknown_q && rp_timer_q == '0 && rank_free))
  `CPT_MCS_ASSERT(
      MrsBanksClosed,
      !issue_mrs || (all_closed && !unknown_q && rp_timer_q == '0 && mrd_timer_q == '0 && dead_timer_q == '0))
  `CPT_MCS_ASSERT(ColToOpenBank, !col_issue_i.valid || open_q[col_issue_i.bank])
  `CPT_MCS_ASSERT(
      RdTiming, !issue_rd || (rcd_timer_q[col_issue_i.bank] == '0 && rd_timer_q[col_group] == '0))
  `CPT_MCS_ASSERT(
      WrTiming, !issue_wr || (rcd_timer_q[col_issue_i.bank] == '0 && wr_timer_q[col_group] == '0))
  `CPT_MCS_ASSERT(
      OneCommandPerBank,
      !(col_issue_i.valid && (issue_act || issue_pre) && row_issue_i.bank == col_issue_i.bank))
  `CPT_MCS_ASSERT(
      NoColumnWithRankCommand,
      !(col_issue_i.valid && (issue_prea || issue_ref || issue_mrs || issue_zqcs || issue_zqcl)))

  // Outputs against the counters they come from
  `CPT_MCS_ASSERT(OpenRowsCounted, any_open_o == (open_q != '0))
  `CPT_MCS_ASSERT(UnknownMeansClosed, !bank_unknown_o || !(|act_ok_o))
  `CPT_MCS_ASSERT_KNOWN(OkKnown, {act_ok_o, pre_ok_o, rd_ok_o, wr_ok_o, prea_ok_o, ref_ok_o,
                                  mrs_ok_o, zq_ok_o, quiet_o, faw_last_o})
  `CPT_MCS_ASSERT_KNOWN(OpenKnown, {bank_open_o, bank_unknown_o, bank_idle_o})
`endif

endmodule
