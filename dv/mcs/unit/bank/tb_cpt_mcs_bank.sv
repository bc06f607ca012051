// Bank unit testbench: every output checked each cycle against a model of issue cycles

module tb_cpt_mcs_bank;
  import cpt_mcs_pkg::*;

  localparam longint WatchdogCycles = 2_000_000;
  localparam int CyclesPerSet = 20_000;
  localparam int NumRandomSets = 12;
  localparam longint Never = -1_000_000;
  localparam longint AgeMax = 255;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                    clk;
  logic                    rst_n;
  cfg_t                    cfg;
  row_cmd_t                row_issue;
  col_cmd_t                col_issue;
  logic                    banks_closed;
  logic     [NumBanks-1:0] bank_open;
  row_t     [NumBanks-1:0] bank_row;
  logic                    bank_unknown;
  logic                    any_open;
  logic     [NumBanks-1:0] act_ok;
  logic     [NumBanks-1:0] pre_ok;
  logic     [NumBanks-1:0] rd_ok;
  logic     [NumBanks-1:0] wr_ok;
  logic     [NumBanks-1:0] bank_idle;
  logic                    faw_last;
  logic                    prea_ok;
  logic                    ref_ok;
  logic                    mrs_ok;
  logic                    zq_ok;
  logic                    quiet;

  cpt_mcs_bank dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .row_issue_i   (row_issue),
      .col_issue_i   (col_issue),
      .banks_closed_i(banks_closed),
      .bank_open_o   (bank_open),
      .bank_row_o    (bank_row),
      .bank_unknown_o(bank_unknown),
      .any_open_o    (any_open),
      .act_ok_o      (act_ok),
      .pre_ok_o      (pre_ok),
      .rd_ok_o       (rd_ok),
      .wr_ok_o       (wr_ok),
      .bank_idle_o   (bank_idle),
      .faw_last_o    (faw_last),
      .prea_ok_o     (prea_ok),
      .ref_ok_o      (ref_ok),
      .mrs_ok_o      (mrs_ok),
      .zq_ok_o       (zq_ok),
      .quiet_o       (quiet)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle count and watchdog
  longint cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  int errors;

  // ---------------------------------------------------------------------------
  // Model: issue cycle of every command
  // ---------------------------------------------------------------------------

  typedef struct {
    longint rcd, rp, ras, rc, rrd_s, rrd_l, faw, ccd_s, ccd_l, rtp, wr, wtr_s, wtr_l, rtw;
    longint rfc, mrd, mod, zqcs, zqcl, page_idle;
  } timing_t;

  timing_t tim;

  bit      open_m        [     NumBanks];
  row_t    row_m         [     NumBanks];
  bit      unknown_m;
  longint  last_act      [     NumBanks];
  longint  last_pre      [     NumBanks];
  longint  last_rd       [     NumBanks];
  longint  last_wr       [     NumBanks];
  longint  last_use      [     NumBanks];
  longint  last_rd_group [NumBankGroups];
  longint  last_wr_group [NumBankGroups];
  longint  last_act_group[NumBankGroups];
  longint  last_act_any;
  longint  last_pre_any;
  longint  last_rd_any;
  longint  last_ref;
  longint  last_zqcs;
  longint  last_zqcl;
  longint  last_mrs;
  longint  act_history   [            $];

  function automatic void model_reset();
    foreach (open_m[bank]) begin
      open_m[bank]   = 0;
      row_m[bank]    = '0;
      last_act[bank] = Never;
      last_pre[bank] = Never;
      last_rd[bank]  = Never;
      last_wr[bank]  = Never;
      last_use[bank] = Never;
    end
    foreach (last_rd_group[group]) begin
      last_rd_group[group]  = Never;
      last_wr_group[group]  = Never;
      last_act_group[group] = Never;
    end
    unknown_m    = 1;
    last_act_any = Never;
    last_pre_any = Never;
    last_rd_any  = Never;
    last_ref     = Never;
    last_zqcs    = Never;
    last_zqcl    = Never;
    last_mrs     = Never;
    act_history.delete();
  endfunction

  function automatic int group_of(int bank);
    return bank / BanksPerGroup;
  endfunction

  function automatic longint later(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Earliest cycles set by REF, ZQ and MRS for any command but MRS
  function automatic longint rank_earliest();
    longint when;
    when = later(last_ref + tim.rfc, last_zqcs + tim.zqcs);
    when = later(when, last_zqcl + tim.zqcl);
    return later(when, last_mrs + tim.mod);
  endfunction

  function automatic longint fourth_act();
    return (act_history.size() >= 4) ? act_history[act_history.size()-4] : Never;
  endfunction

  function automatic longint act_earliest(int bank);
    longint when;
    when = later(last_act[bank] + tim.rc, last_pre[bank] + tim.rp);
    when = later(when, last_act_any + tim.rrd_s);
    when = later(when, last_act_group[group_of(bank)] + tim.rrd_l);
    when = later(when, fourth_act() + tim.faw);
    return later(when, rank_earliest());
  endfunction

  function automatic longint pre_earliest(int bank);
    longint when;
    when = later(last_act[bank] + tim.ras, last_rd[bank] + tim.rtp);
    when = later(when, last_wr[bank] + tim.wr);
    return later(when, rank_earliest());
  endfunction

  function automatic longint rd_earliest(int bank);
    longint when;
    when = last_act[bank] + tim.rcd;
    for (int group = 0; group < NumBankGroups; group++) begin
      bit same = group == group_of(bank);
      when = later(when, last_rd_group[group] + (same ? tim.ccd_l : tim.ccd_s));
      when = later(when, last_wr_group[group] + (same ? tim.wtr_l : tim.wtr_s));
    end
    return when;
  endfunction

  function automatic longint wr_earliest(int bank);
    longint when;
    when = later(last_act[bank] + tim.rcd, last_rd_any + tim.rtw);
    for (int group = 0; group < NumBankGroups; group++) begin
      bit same = group == group_of(bank);
      when = later(when, last_wr_group[group] + (same ? tim.ccd_l : tim.ccd_s));
    end
    return when;
  endfunction

  function automatic longint prea_earliest();
    longint when;
    when = rank_earliest();
    foreach (open_m[bank]) if (open_m[bank]) when = later(when, pre_earliest(bank));
    return when;
  endfunction

  function automatic bit all_closed();
    foreach (open_m[bank]) if (open_m[bank]) return 0;
    return 1;
  endfunction

  function automatic longint refzq_earliest();
    return later(last_pre_any + tim.rp, rank_earliest());
  endfunction

  function automatic longint mrs_earliest();
    longint when;
    when = later(last_pre_any + tim.rp, last_mrs + tim.mrd);
    when = later(when, last_ref + tim.rfc);
    when = later(when, last_zqcs + tim.zqcs);
    return later(when, last_zqcl + tim.zqcl);
  endfunction

  // Every constraint of every earlier command
  function automatic longint quiet_earliest();
    longint when;
    when = later(refzq_earliest(), mrs_earliest());
    when = later(when, last_act_any + tim.rrd_s);
    when = later(when, fourth_act() + tim.faw);
    foreach (open_m[bank]) begin
      when = later(when, act_earliest(bank));
      when = later(when, pre_earliest(bank));
      when = later(when, rd_earliest(bank));
      when = later(when, wr_earliest(bank));
    end
    return when;
  endfunction

  // Legal at cycle `when` given the commands recorded so far
  function automatic bit act_legal(int bank, longint when);
    return !open_m[bank] && !unknown_m && when >= act_earliest(bank);
  endfunction

  function automatic bit pre_legal(int bank, longint when);
    return open_m[bank] && when >= pre_earliest(bank);
  endfunction

  function automatic bit rd_legal(int bank, longint when);
    return open_m[bank] && when >= rd_earliest(bank);
  endfunction

  function automatic bit wr_legal(int bank, longint when);
    return open_m[bank] && when >= wr_earliest(bank);
  endfunction

  function automatic bit prea_legal(longint when);
    return when >= prea_earliest();
  endfunction

  function automatic bit refzq_legal(longint when);
    return all_closed() && !unknown_m && when >= refzq_earliest();
  endfunction

  function automatic bit mrs_legal(longint when);
    return all_closed() && !unknown_m && when >= mrs_earliest();
  endfunction

  // A window's all-closed mark applies before the commands of its cycle
  function automatic void model_issue(row_cmd_t row, col_cmd_t col, bit closed, longint now);
    if (closed) begin
      foreach (open_m[other]) open_m[other] = 0;
      unknown_m = 0;
    end
    if (row.valid) begin
      int bank = int'(row.bank);
      unique case (row.cmd)
        CmdAct: begin
          open_m[bank] = 1;
          row_m[bank] = row.arg[RowW-1:0];
          last_act[bank] = now;
          last_use[bank] = now;
          last_act_any = now;
          last_act_group[group_of(bank)] = now;
          act_history.push_back(now);
          if (act_history.size() > 4) void'(act_history.pop_front());
        end
        CmdPre: begin
          open_m[bank]   = 0;
          last_pre[bank] = now;
          last_pre_any   = now;
        end
        CmdPrea: begin
          foreach (open_m[other]) begin
            open_m[other]   = 0;
            last_pre[other] = now;
          end
          last_pre_any = now;
          unknown_m = 0;
        end
        CmdRef:  last_ref = now;
        CmdMrs:  last_mrs = now;
        CmdZqcs: last_zqcs = now;
        CmdZqcl: last_zqcl = now;
        default: $fatal(1, "row command %s in the model", row.cmd.name());
      endcase
    end
    if (col.valid) begin
      int bank = int'(col.bank);
      last_use[bank] = now;
      if (col.write) begin
        last_wr[bank] = now;
        last_wr_group[group_of(bank)] = now;
      end else begin
        last_rd[bank] = now;
        last_rd_group[group_of(bank)] = now;
        last_rd_any = now;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output check in cycle `now`: legality in now+1, commands through now-1
  // ---------------------------------------------------------------------------

  task automatic expect_bit(string name, int index, logic got, bit want);
    if (got !== want) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s[%0d] is %b, expected %b", cycle, name, index, got, want);
      end
    end
  endtask

  task automatic check_outputs(longint now);
    bit any;
    any = 0;
    foreach (open_m[bank]) begin
      longint age;
      age = now - last_use[bank];
      if (age > AgeMax) age = AgeMax;
      any |= open_m[bank];
      expect_bit("bank_open", bank, bank_open[bank], open_m[bank]);
      if (open_m[bank] && bank_row[bank] !== row_m[bank]) begin
        errors++;
        $error("cycle %0d: bank %0d row %h, expected %h", now, bank, bank_row[bank], row_m[bank]);
      end
      expect_bit("act_ok", bank, act_ok[bank], act_legal(bank, now + 1));
      expect_bit("pre_ok", bank, pre_ok[bank], pre_legal(bank, now + 1));
      expect_bit("rd_ok", bank, rd_ok[bank], rd_legal(bank, now + 1));
      expect_bit("wr_ok", bank, wr_ok[bank], wr_legal(bank, now + 1));
      expect_bit("bank_idle", bank, bank_idle[bank], open_m[bank] && age >= tim.page_idle);
    end
    expect_bit("any_open", 0, any_open, any);
    expect_bit("bank_unknown", 0, bank_unknown, unknown_m);
    expect_bit("prea_ok", 0, prea_ok, prea_legal(now + 1));
    expect_bit("ref_ok", 0, ref_ok, refzq_legal(now + 1));
    expect_bit("zq_ok", 0, zq_ok, refzq_legal(now + 1));
    expect_bit("mrs_ok", 0, mrs_ok, mrs_legal(now + 1));
    expect_bit("quiet", 0, quiet, all_closed() && now + 1 >= quiet_earliest());
    // An ACT now and another in now+1: the third newest so far becomes the
    // fourth before the second one
    expect_bit("faw_last", 0, faw_last,
               act_history.size() >= 3 && now + 1 < act_history[act_history.size()-3] + tim.faw);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic row_cmd_t make_row(cmd_e cmd, int bank);
    row_cmd_t row;
    row = '0;
    row.valid = 1'b1;
    row.cmd = cmd;
    row.bank = bank_t'(bank);
    if (cmd == CmdAct) row.arg = DfiAddrW'($urandom_range(0, (1 << RowW) - 1));
    return row;
  endfunction

  function automatic col_cmd_t make_col(bit write, int bank);
    col_cmd_t col;
    col = '0;
    col.valid = 1'b1;
    col.write = write;
    col.bank = bank_t'(bank);
    col.col = col_t'($urandom);
    return col;
  endfunction

  // Weights of the random picker, in percent
  int row_rate;
  int col_rate;
  int prea_rate;
  int rank_rate;
  int closed_rate;

  // One cycle of random legal commands, chosen from the model only
  task automatic drive_random(longint now);
    int       candidates[$];
    row_cmd_t row;
    col_cmd_t col;
    int       row_bank;
    row = '0;
    col = '0;
    row_bank = -1;

    if ($urandom_range(99) < prea_rate && prea_legal(now)) begin
      row = make_row(CmdPrea, 0);
    end else if ($urandom_range(99) < rank_rate && refzq_legal(now)) begin
      unique case ($urandom_range(
          2
      ))
        0: row = make_row(CmdRef, 0);
        1: row = make_row(CmdZqcs, 0);
        default: row = make_row(CmdZqcl, 0);
      endcase
    end else if ($urandom_range(99) < rank_rate && mrs_legal(now)) begin
      row = make_row(CmdMrs, $urandom_range(6));
      row.arg = DfiAddrW'($urandom_range(0, 16'h3FFF));
    end else if ($urandom_range(99) < row_rate) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (act_legal(bank, now) || pre_legal(bank, now)) candidates.push_back(bank);
      end
      if (candidates.size() > 0) begin
        row_bank = candidates[$urandom_range(candidates.size()-1)];
        row = make_row(open_m[row_bank] ? CmdPre : CmdAct, row_bank);
      end
    end

    // A column command only beside ACT or PRE, and to another bank
    if ((!row.valid || row.cmd inside {CmdAct, CmdPre}) && $urandom_range(99) < col_rate) begin
      bit write;
      write = 1'($urandom_range(1));
      candidates.delete();
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (bank != row_bank && (write ? wr_legal(bank, now) : rd_legal(bank, now))) begin
          candidates.push_back(bank);
        end
      end
      if (candidates.size() > 0) begin
        col = make_col(write, candidates[$urandom_range(candidates.size()-1)]);
      end
    end

    row_issue <= row;
    col_issue <= col;
    banks_closed <= $urandom_range(999) < closed_rate;
  endtask

  task automatic idle_inputs();
    row_issue <= '0;
    col_issue <= '0;
    banks_closed <= 1'b0;
  endtask

  // Drive the timing set into cfg
  task automatic apply_timing();
    cfg           = '0;
    cfg.t_rcd     = 6'(tim.rcd);
    cfg.t_rp      = 6'(tim.rp);
    cfg.t_ras     = 7'(tim.ras);
    cfg.t_rc      = 7'(tim.rc);
    cfg.t_rrd_s   = 4'(tim.rrd_s);
    cfg.t_rrd_l   = 4'(tim.rrd_l);
    cfg.t_faw     = 6'(tim.faw);
    cfg.t_ccd_s   = 3'(tim.ccd_s);
    cfg.t_ccd_l   = 3'(tim.ccd_l);
    cfg.t_rtp     = 4'(tim.rtp);
    cfg.t_wr      = 6'(tim.wr);
    cfg.t_wtr_s   = 5'(tim.wtr_s);
    cfg.t_wtr_l   = 5'(tim.wtr_l);
    cfg.t_rtw     = 5'(tim.rtw);
    cfg.t_rfc     = 10'(tim.rfc);
    cfg.t_mrd     = 4'(tim.mrd);
    cfg.t_mod     = 6'(tim.mod);
    cfg.t_zqcs    = 7'(tim.zqcs);
    cfg.t_zqcl    = 10'(tim.zqcl);
    cfg.page_idle = 8'(tim.page_idle);
  endtask

  // Reset values of the timing registers
  function automatic timing_t reset_timing();
    timing_t t;
    t = '{
        rcd: 6,
        rp: 6,
        ras: 13,
        rc: 19,
        rrd_s: 1,
        rrd_l: 2,
        faw: 9,
        ccd_s: 1,
        ccd_l: 2,
        rtp: 4,
        wr: 11,
        wtr_s: 6,
        wtr_l: 8,
        rtw: 4,
        rfc: 140,
        mrd: 2,
        mod: 7,
        zqcs: 32,
        zqcl: 128,
        page_idle: 64
    };
    return t;
  endfunction

  // Small values so that every constraint binds often; 0 is legal and means 1
  function automatic timing_t random_timing();
    timing_t t;
    t.rcd       = longint'($urandom_range(0, 6));
    t.rp        = longint'($urandom_range(0, 6));
    t.ras       = longint'($urandom_range(0, 12));
    t.rc        = longint'($urandom_range(0, 16));
    t.rrd_s     = longint'($urandom_range(0, 3));
    t.rrd_l     = longint'($urandom_range(0, 5));
    t.faw       = longint'($urandom_range(0, 20));
    t.ccd_s     = longint'($urandom_range(0, 3));
    t.ccd_l     = longint'($urandom_range(0, 5));
    t.rtp       = longint'($urandom_range(0, 8));
    t.wr        = longint'($urandom_range(0, 14));
    t.wtr_s     = longint'($urandom_range(0, 8));
    t.wtr_l     = longint'($urandom_range(0, 10));
    t.rtw       = longint'($urandom_range(0, 6));
    t.rfc       = longint'($urandom_range(0, 40));
    t.mrd       = longint'($urandom_range(0, 4));
    t.mod       = longint'($urandom_range(0, 8));
    t.zqcs      = longint'($urandom_range(0, 30));
    t.zqcl      = longint'($urandom_range(0, 60));
    t.page_idle = longint'($urandom_range(0, 12));
    return t;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // Random legal traffic with a check in every cycle
  task automatic run_random(int cycles);
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      check_outputs(cycle);
      drive_random(cycle);
      @(posedge clk);
      count_edges(row_issue, col_issue, cycle);
      model_issue(row_issue, col_issue, banks_closed, cycle);
    end
    @(negedge clk);
    idle_inputs();
  endtask

  // One command on the next edge, recorded in the model
  task automatic issue(row_cmd_t row, col_cmd_t col);
    @(negedge clk);
    check_outputs(cycle);
    row_issue <= row;
    col_issue <= col;
    banks_closed <= 1'b0;
    @(posedge clk);
    model_issue(row, col, 1'b0, cycle);
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      check_outputs(cycle);
      @(posedge clk);
    end
  endtask

  // First cycle in which the ok of `bank` reads 1 (ACT or RD), or -1
  task automatic first_ok(input bit read, input int bank, input int limit, output longint when);
    when = -1;
    for (int step = 0; step < limit; step++) begin
      @(negedge clk);
      if ((read ? rd_ok[bank] : act_ok[bank]) === 1'b1) begin
        when = cycle;
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases with the expected cycles written out
  // ---------------------------------------------------------------------------

  task automatic directed_cases();
    longint act_cycle;
    longint when;

    tim = reset_timing();
    apply_timing();
    reset_dut();

    // The bank state is unknown until a PREA
    @(negedge clk);
    if (bank_unknown !== 1'b1 || act_ok !== '0 || ref_ok !== 1'b0 || prea_ok !== 1'b1) begin
      errors++;
      $error("after reset: unknown %b act_ok %h ref_ok %b prea_ok %b", bank_unknown, act_ok,
             ref_ok, prea_ok);
    end
    issue(make_row(CmdPrea, 0), '0);

    // PREA in c, T_RP 6: ACT legal from c+6, so act_ok first reads 1 in c+5
    act_cycle = cycle - 1;
    first_ok(1'b0, 5, 20, when);
    if (when != act_cycle + tim.rp - 1) begin
      errors++;
      $error("act_ok after PREA in %0d first in %0d, expected %0d", act_cycle, when,
             act_cycle + tim.rp - 1);
    end
    wait_cycles(2);

    // ACT in c, T_RCD 6: rd_ok first reads 1 in c+5
    issue(make_row(CmdAct, 5), '0);
    act_cycle = cycle - 1;
    first_ok(1'b1, 5, 20, when);
    if (when != act_cycle + tim.rcd - 1) begin
      errors++;
      $error("rd_ok after ACT in %0d first in %0d, expected %0d", act_cycle, when,
             act_cycle + tim.rcd - 1);
    end

    // T_RCD 1 allows the column command in the very next cycle, which the
    // picker knows; the bank unit says so one cycle after the ACT
    tim.rcd = 1;
    apply_timing();
    issue(make_row(CmdAct, 9), '0);
    act_cycle = cycle - 1;
    if (rd_ok[9] !== 1'b1) begin
      errors++;
      $error("T_RCD 1: rd_ok[9] %b in cycle %0d after the ACT in %0d", rd_ok[9], cycle, act_cycle);
    end
    wait_cycles(40);

    // Four ACTs with T_FAW 9 and T_RRD 1: faw_last on the fourth
    tim = reset_timing();
    tim.rrd_l = 1;
    tim.faw = 9;
    apply_timing();
    reset_dut();
    issue(make_row(CmdPrea, 0), '0);
    wait_cycles(8);
    for (int bank = 0; bank < 3; bank++) issue(make_row(CmdAct, bank * 4), '0);
    if (faw_last !== 1'b1) begin
      errors++;
      $error("faw_last is %b after three ACTs two cycles apart", faw_last);
    end
    wait_cycles(40);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    cfg = '0;
    idle_inputs();

    directed_cases();

    // Reset timings, traffic as the picker would make it
    tim = reset_timing();
    apply_timing();
    reset_dut();
    row_rate = 60;
    col_rate = 70;
    prea_rate = 1;
    rank_rate = 20;
    closed_rate = 1;
    run_random(CyclesPerSet);

    for (int set = 0; set < NumRandomSets; set++) begin
      tim = random_timing();
      apply_timing();
      reset_dut();
      row_rate = $urandom_range(20, 90);
      col_rate = $urandom_range(20, 90);
      prea_rate = $urandom_range(0, 4);
      rank_rate = $urandom_range(5, 60);
      closed_rate = $urandom_range(0, 3);
      run_random(CyclesPerSet);
    end

    $display("%0d cycles", cycle);
    if (errors != 0) $fatal(1, "TEST tb_cpt_mcs_bank FAILED: %0d mismatches", errors);
    $display("TEST tb_cpt_mcs_bank PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Coverage of the edges that matter
  // ---------------------------------------------------------------------------

  int act_at_edge;
  int col_at_edge;
  int pre_at_edge;

  function automatic void count_edges(row_cmd_t row, col_cmd_t col, longint now);
    if (row.valid && row.cmd == CmdAct && act_earliest(int'(row.bank)) == now) act_at_edge++;
    if (row.valid && row.cmd == CmdPre && pre_earliest(int'(row.bank)) == now) pre_at_edge++;
    if (col.valid && (col.write ? wr_earliest(
            int'(col.bank)
        ) : rd_earliest(
            int'(col.bank)
        )) == now) begin
      col_at_edge++;
    end
  endfunction

  final begin
    $display("commands at their earliest cycle: ACT %0d, PRE %0d, column %0d", act_at_edge,
             pre_at_edge, col_at_edge);
  end

endmodule
