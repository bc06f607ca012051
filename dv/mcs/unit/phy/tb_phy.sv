// Self-test of the DFI PHY and rank model and the APB master, against a stand-in controller

`timescale 1ns / 1ps

module tb_phy;
  import cpt_mcs_pkg::*;
  import cpt_mcs_regmap_pkg::*;

  typedef logic [BurstBeats-1:0][BeatW-1:0] burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // DFI and windows
  dfi_cmd_t [NumPhases-1:0] dfi_cmd;
  logic [NumPhases-1:0] wrdata_en;
  dfi_data_t wrdata;
  logic [NumPhases-1:0] rddata_en;
  logic [NumPhases-1:0] rddata_valid;
  dfi_data_t rddata;
  logic phymstr_req;
  logic [1:0] phymstr_type;
  logic phymstr_state_sel;
  logic phymstr_cs_state;
  logic phymstr_ack = 1'b0;
  logic phyupd_req;
  logic [1:0] phyupd_type;
  logic phyupd_ack = 1'b0;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  cpt_mcs_dfi_phy u_phy (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .dfi_cmd_i              (dfi_cmd),
      .dfi_wrdata_en_i        (wrdata_en),
      .dfi_wrdata_i           (wrdata),
      .dfi_rddata_en_i        (rddata_en),
      .dfi_rddata_valid_o     (rddata_valid),
      .dfi_rddata_o           (rddata),
      .dfi_phymstr_req_o      (phymstr_req),
      .dfi_phymstr_type_o     (phymstr_type),
      .dfi_phymstr_state_sel_o(phymstr_state_sel),
      .dfi_phymstr_cs_state_o (phymstr_cs_state),
      .dfi_phymstr_ack_i      (phymstr_ack),
      .dfi_phyupd_req_o       (phyupd_req),
      .dfi_phyupd_type_o      (phyupd_type),
      .dfi_phyupd_ack_i       (phyupd_ack)
  );

  cpt_mcs_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  int failures = 0;

  task automatic fail(string text);
    failures++;
    $error("%s", text);
  endtask

  // ---------------------------------------------------------------------------
  // Stand-in controller: commands and data by cycle, levels from the queue
  // ---------------------------------------------------------------------------

  localparam int RowPhase = 1;
  localparam int RdPhase = 2;
  localparam int WrPhase = 0;

  dfi_cmd_t cmd_plan[longint];  // by DRAM clock
  dfi_data_t wr_plan[longint];  // by cycle
  bit rden_plan[longint];
  logic level_cke = 1'b0;
  logic level_reset_n = 1'b0;
  bit odt_in_reset = 0;  // a wrong reset pattern for the reset check

  function automatic dfi_cmd_t deselect();
    dfi_cmd_t phase_cmd;
    phase_cmd.cs_n = 1'b1;
    phase_cmd.act_n = 1'b1;
    phase_cmd.address = '1;
    phase_cmd.bg = '0;
    phase_cmd.ba = '0;
    phase_cmd.odt = 1'b0;
    phase_cmd.cke = level_cke;
    phase_cmd.reset_n = level_reset_n;
    return phase_cmd;
  endfunction

  function automatic dfi_cmd_t make(cmd_e cmd, int bank = 0, int arg = 0);
    dfi_cmd_t phase_cmd = deselect();
    phase_cmd.cs_n = 1'b0;
    if (cmd inside {CmdAct, CmdRd, CmdWr, CmdPre}) {phase_cmd.bg, phase_cmd.ba} = 4'(bank);
    case (cmd)
      CmdAct: begin
        phase_cmd.act_n = 1'b0;
        phase_cmd.address[RowW-1:0] = RowW'(arg);
      end
      CmdRd, CmdWr: begin
        phase_cmd.address[16:14] = cmd == CmdRd ? 3'b101 : 3'b100;
        phase_cmd.address[10] = 1'b0;
        phase_cmd.address[9:0] = 10'(arg * 8);
      end
      CmdPre, CmdPrea: begin
        phase_cmd.address[16:14] = 3'b010;
        phase_cmd.address[10] = cmd == CmdPrea;
      end
      CmdRef: phase_cmd.address[16:14] = 3'b001;
      CmdMrs: begin
        phase_cmd.address = {1'b0, 3'b000, 14'(arg)};
        {phase_cmd.bg, phase_cmd.ba} = {1'b0, 3'(bank)};
      end
      CmdZqcs, CmdZqcl: begin
        phase_cmd.address[16:14] = 3'b110;
        phase_cmd.address[10] = cmd == CmdZqcl;
      end
      default: ;
    endcase
    return phase_cmd;
  endfunction

  // Plan a command; WR also plans its data and RD its read enable
  function automatic void plan(longint cycle, int phase, cmd_e cmd, int bank = 0, int arg = 0,
                               burst_t beats = '0);
    cmd_plan[4*cycle+phase] = make(cmd, bank, arg);
    if (cmd == CmdWr) begin
      dfi_data_t data;
      for (int slot = 0; slot < NumPhases; slot++) data[slot] = {beats[2*slot+1], beats[2*slot]};
      wr_plan[cycle+u_phy.wr_delay] = data;
    end
    if (cmd == CmdRd) rden_plan[cycle+u_phy.rden_delay] = 1;
  endfunction

  function automatic void plan_raw(longint cycle, int phase, dfi_cmd_t phase_cmd);
    cmd_plan[4*cycle+phase] = phase_cmd;
  endfunction

  always @(u_phy.sampled) begin : drive
    dfi_cmd_t [NumPhases-1:0] next_cmd;
    longint cycle;
    longint clock;
    cycle = u_phy.cyc;
    if (!rst_n) begin
      cmd_plan.delete();
      wr_plan.delete();
      rden_plan.delete();
      level_cke = 1'b0;
      level_reset_n = 1'b0;
    end
    for (int phase = 0; phase < NumPhases; phase++) begin
      clock = 4 * cycle + phase;
      next_cmd[phase] = deselect();
      if (cmd_plan.exists(clock)) begin
        next_cmd[phase] = cmd_plan[clock];
        next_cmd[phase].cke = level_cke;
        next_cmd[phase].reset_n = level_reset_n;
        cmd_plan.delete(clock);
      end
      if (!rst_n && odt_in_reset) next_cmd[phase].odt = 1'b1;
    end
    dfi_cmd <= next_cmd;
    wrdata_en <= wr_plan.exists(cycle) ? '1 : '0;
    wrdata <= wr_plan.exists(cycle) ? wr_plan[cycle] : '0;
    rddata_en <= rden_plan.exists(cycle) ? '1 : '0;
    wr_plan.delete(cycle);
    rden_plan.delete(cycle);
  end

  initial begin
    dfi_cmd = {NumPhases{deselect()}};
    wrdata_en = '0;
    wrdata = '0;
    rddata_en = '0;
  end

  task automatic wait_until(longint cycle);
    while (u_phy.cyc < cycle) @(u_phy.sampled);
  endtask

  // ---------------------------------------------------------------------------
  // Read data monitor
  // ---------------------------------------------------------------------------

  typedef struct {
    longint first;  // DRAM clock of the first beats
    burst_t beats;
  } seen_burst_t;

  seen_burst_t seen[$];
  burst_t partial;
  int partial_count = 0;
  longint partial_first;
  longint last_valid_clock = -100;
  int valid_gaps = 0;  // valid phases that did not follow the previous one

  always @(u_phy.sampled) begin : monitor
    longint cycle;
    longint clock;
    cycle = u_phy.cyc - 1;
    for (int phase = 0; phase < NumPhases; phase++) begin
      if (rddata_valid[phase]) begin
        clock = 4 * cycle + phase;
        if (last_valid_clock != clock - 1) valid_gaps++;
        last_valid_clock = clock;
        if (partial_count == 0) partial_first = clock;
        partial[2*partial_count] = rddata[phase][BeatW-1:0];
        partial[2*partial_count+1] = rddata[phase][2*BeatW-1:BeatW];
        partial_count++;
        if (partial_count == NumPhases) begin
          seen.push_back('{first: partial_first, beats: partial});
          partial_count = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stand-in register port with the firmware queue
  // ---------------------------------------------------------------------------

  typedef struct {
    cmdq_op_e    op;
    int          mr;
    logic [23:0] arg;
  } fw_entry_t;

  fw_entry_t fw_queue[$];
  bit fw_busy = 0;
  bit bank_unknown = 1;
  logic [31:0] reg_ctrl = CtrlReset;
  logic [31:0] reg_arg = '0;
  logic [31:0] irq_status = '0;

  function automatic bit mapped(logic [11:0] addr);
    return addr inside {RegId, RegCtrl, RegIrqStatus, RegCmdqArg, RegCmdqPush, RegCmdqStatus};
  endfunction

  assign pready = psel && penable;
  always_comb begin
    pslverr = 1'b0;
    prdata  = '0;
    if (psel && penable) begin
      if (!mapped(paddr)) pslverr = 1'b1;
      else if (pwrite && paddr inside {RegId, RegCmdqStatus}) pslverr = 1'b1;
      else if (pwrite && paddr == RegCmdqPush && fw_queue.size() >= CmdqEntries) pslverr = 1'b1;
      case (paddr)
        RegId: prdata = 32'h4D43_5331;
        RegCtrl: prdata = reg_ctrl;
        RegIrqStatus: prdata = irq_status;
        RegCmdqArg: prdata = reg_arg;
        RegCmdqStatus:
        prdata = {25'b0, level_reset_n, level_cke, fw_busy, 4'(fw_queue.size())};
        default: prdata = '0;
      endcase
    end
  end

  always @(posedge clk) begin : register_write
    if (psel && penable && pwrite && !pslverr) begin
      case (paddr)
        RegCtrl: reg_ctrl <= pwdata;
        RegIrqStatus: irq_status <= irq_status & ~pwdata;
        RegCmdqArg: reg_arg <= pwdata;
        RegCmdqPush: fw_queue.push_back('{op: cmdq_op_e'(pwdata[3:0]), mr: pwdata[6:4],
                                          arg: reg_arg[23:0]});
        default: ;
      endcase
    end
  end

  // Queue runner with the specification's reset timings in cycles
  task automatic fw_precharge_first();
    if (bank_unknown) begin
      plan(u_phy.cyc + 1, RowPhase, CmdPrea);
      wait_until(u_phy.cyc + 1 + 6);
      bank_unknown = 0;
    end
  endtask

  initial begin : fw_runner
    forever begin
      fw_entry_t entry;
      @(u_phy.sampled);
      if (fw_queue.size() == 0) continue;
      fw_busy = 1;
      entry = fw_queue.pop_front();
      case (entry.op)
        OpResetN: level_reset_n = entry.arg[0];
        OpCke: level_cke = entry.arg[0];
        OpWait: repeat (entry.arg) @(u_phy.sampled);
        OpMrs: begin
          fw_precharge_first();
          plan(u_phy.cyc + 1, RowPhase, CmdMrs, entry.mr, int'(entry.arg[13:0]));
          wait_until(u_phy.cyc + 1 + 7);
        end
        OpZqcl: begin
          fw_precharge_first();
          plan(u_phy.cyc + 1, RowPhase, CmdZqcl);
          wait_until(u_phy.cyc + 1 + 128);
        end
        default: ;
      endcase
      fw_busy = 0;
      if (fw_queue.size() == 0) irq_status[IrqCmdqDoneBit] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stand-in window acknowledge
  // ---------------------------------------------------------------------------

  bit responder_on = 1;
  int ack_delay = 3;
  int mstr_wait = 0;
  int upd_wait = 0;

  always @(u_phy.sampled) begin : responder
    if (!rst_n) begin
      phymstr_ack <= 1'b0;
      phyupd_ack  <= 1'b0;
      mstr_wait = 0;
      upd_wait = 0;
    end else if (responder_on) begin
      if (!phymstr_req) begin
        phymstr_ack <= 1'b0;
        mstr_wait = 0;
      end else if (!phymstr_ack && !phyupd_ack) begin
        mstr_wait++;
        if (mstr_wait > ack_delay) phymstr_ack <= 1'b1;
      end
      if (!phyupd_req) begin
        phyupd_ack <= 1'b0;
        upd_wait = 0;
      end else if (!phyupd_ack && !phymstr_ack && !(phymstr_req && mstr_wait > ack_delay)) begin
        upd_wait++;
        if (upd_wait > ack_delay) phyupd_ack <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function automatic burst_t pattern(int seed);
    data_t data;
    for (int word = 0; word < DataW / 32; word++) begin
      data[word*32+:32] = 32'(seed * 32'h0101_0101 + word);
    end
    return u_phy.encode(data);
  endfunction

  // Expect exactly these rules among the demoted violations since the mark
  task automatic expect_rule(string rule, int mark);
    bit found = 0;
    for (int index = mark; index < u_phy.demoted_rules.size(); index++) begin
      if (u_phy.demoted_rules[index] == rule) found = 1;
    end
    if (!found) fail($sformatf("violation %s was not reported", rule));
    else $display("  caught %s", rule);
  endtask

  task automatic expect_clean(string what, int mark);
    if (u_phy.demoted_rules.size() != mark) begin
      fail($sformatf("%s: unexpected violation %s", what, u_phy.demoted_rules[mark]));
    end
  endtask

  task automatic precharge_all_and_settle();
    longint start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdPrea);
    wait_until(start + 200);
  endtask

  // Write three banks, read them back on the given phase offset
  task automatic traffic(int offset);
    longint start = u_phy.cyc + 2;
    int banks[3] = '{0, 5, 10};
    int mark = u_phy.demoted_rules.size();
    int first_seen = seen.size();
    u_phy.rd_phase_offset = offset;
    foreach (banks[index]) plan(start + 2 * index, RowPhase, CmdAct, banks[index], 100 + index);
    foreach (banks[index]) plan(start + 10 + index, WrPhase, CmdWr, banks[index], index,
                                pattern(offset * 8 + index));
    foreach (banks[index]) plan(start + 30 + index, RdPhase, CmdRd, banks[index], index);
    plan(start + 60, RowPhase, CmdPrea);
    wait_until(start + 90);
    expect_clean($sformatf("traffic on offset %0d", offset), mark);
    if (seen.size() - first_seen != 3) begin
      fail($sformatf("offset %0d: %0d bursts returned, 3 expected", offset,
                     seen.size() - first_seen));
      return;
    end
    foreach (banks[index]) begin
      seen_burst_t burst;
      longint due;
      burst = seen[first_seen+index];
      due = 4 * (start + 30 + index + u_phy.rd_latency) + offset;
      if (burst.first != due)
        fail($sformatf("offset %0d: burst %0d at clock %0d, expected %0d", offset, index,
                       burst.first, due));
      if (burst.beats !== pattern(offset * 8 + index))
        fail($sformatf("offset %0d: burst %0d data differs", offset, index));
    end
  endtask

  // Sixteen reads on consecutive cycles must come back with no gap
  task automatic back_to_back(int offset);
    longint start = u_phy.cyc + 2;
    int gaps_before;
    int mark = u_phy.demoted_rules.size();
    int first_seen = seen.size();
    u_phy.rd_phase_offset = offset;
    for (int group = 0; group < 4; group++) plan(start + 2 * group, RowPhase, CmdAct, group * 4, 7);
    for (int index = 0; index < 16; index++)
      plan(start + 10 + index, RdPhase, CmdRd, (index % 4) * 4, index / 4);
    plan(start + 60, RowPhase, CmdPrea);
    gaps_before = valid_gaps;
    wait_until(start + 90);
    expect_clean($sformatf("back-to-back reads on offset %0d", offset), mark);
    if (seen.size() - first_seen != 16)
      fail($sformatf("offset %0d: %0d of 16 bursts", offset, seen.size() - first_seen));
    if (valid_gaps - gaps_before != 1)
      fail($sformatf("offset %0d: back-to-back bursts have %0d gaps", offset,
                     valid_gaps - gaps_before - 1));
  endtask

  // One violation scenario: plan it, wait, check the rule
  task automatic scenario_rcd();
    longint start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 0, 1);
    plan(start + 5, RdPhase, CmdRd, 0, 0);
    plan(start + 40, RowPhase, CmdPre, 0);
    wait_until(start + 60);
  endtask

  task automatic violations();
    int mark;
    longint start;

    u_phy.demote_errors = 1;

    mark = u_phy.demoted_rules.size();
    scenario_rcd();
    expect_rule("tRCD", mark);

    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RdPhase, CmdRd, 3, 0);
    wait_until(start + 40);
    expect_rule("bank state", mark);

    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 1, 5);
    plan(start + 20, RowPhase, CmdAct, 1, 6);
    plan(start + 40, RowPhase, CmdPre, 1);
    plan(start + 45, RowPhase, CmdAct, 1, 6);
    plan(start + 70, RowPhase, CmdPrea);
    wait_until(start + 80);
    expect_rule("bank state", mark);
    expect_rule("tRP", mark);

    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    for (int index = 0; index < 5; index++)
      plan(start + 2 * index, RowPhase, CmdAct, (index % 4) * 4 + index / 4, 9);
    plan(start + 40, RowPhase, CmdPrea);
    wait_until(start + 50);
    expect_rule("tFAW", mark);

    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 4, 2);
    plan(start + 8, RdPhase, CmdRd, 4, 0);
    plan(start + 9, RdPhase, CmdRd, 4, 1);
    plan(start + 40, RowPhase, CmdPrea);
    wait_until(start + 50);
    expect_rule("tCCD_L", mark);

    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 4, 2);
    plan(start + 8, WrPhase, CmdWr, 4, 0, pattern(1));
    plan(start + 15, RdPhase, CmdRd, 4, 0);
    plan(start + 18, WrPhase, CmdWr, 4, 1, pattern(2));
    plan(start + 40, RowPhase, CmdPrea);
    wait_until(start + 60);
    expect_rule("tWTR_L", mark);
    expect_rule("tRTW", mark);

    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 6, 2);
    plan(start + 5, RowPhase, CmdPre, 6);
    plan(start + 20, RowPhase, CmdAct, 6, 2);
    plan(start + 28, WrPhase, CmdWr, 6, 0, pattern(3));
    plan(start + 38, RowPhase, CmdPre, 6);
    wait_until(start + 60);
    expect_rule("tRAS", mark);
    expect_rule("tWR", mark);

    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 2, 2);
    plan(start + 20, RowPhase, CmdRef);
    plan(start + 30, RowPhase, CmdPrea);
    wait_until(start + 200);
    expect_rule("bank state", mark);

    // WR without data, read enable without RD
    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 2, 2);
    plan(start + 8, WrPhase, CmdWr, 2, 0, pattern(4));
    wr_plan.delete(start + 8 + u_phy.wr_delay);
    rden_plan[start+12] = 1;
    plan(start + 30, RowPhase, CmdPrea);
    wait_until(start + 40);
    expect_rule("write data", mark);
    expect_rule("read enable", mark);

    // Auto-precharge bit, odt high
    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 2, 2);
    begin
      dfi_cmd_t phase_cmd = make(CmdRd, 2, 0);
      phase_cmd.address[10] = 1'b1;
      plan_raw(start + 8, RdPhase, phase_cmd);
      rden_plan[start+8+u_phy.rden_delay] = 1;
    end
    plan(start + 30, RowPhase, CmdPrea);
    wait_until(start + 60);
    expect_rule("encoding", mark);

    // Command while CKE is low
    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    level_cke = 1'b0;
    plan(start, RowPhase, CmdAct, 2, 2);
    wait_until(start + 4);
    level_cke = 1'b1;
    wait_until(start + 10);
    expect_rule("power", mark);

    // Refresh credit with tREFI of 2000 cycles: nine REFs credit eight pulled
    // in, then 16 ticks without a REF leave eight owed (no violation), the
    // 17th nine
    mark = u_phy.demoted_rules.size();
    u_phy.t_refi = 8000;
    u_phy.ref_expected = 1;
    start = u_phy.cyc + 2;
    for (int index = 0; index < 9; index++) plan(start + 150 * index, RowPhase, CmdRef);
    wait_until(start + 33_000);
    expect_clean("eight refreshes owed after eight pulled in", mark);
    wait_until(start + 34_100);
    expect_rule("refresh interval", mark);
    u_phy.check_refresh_gap = 1;
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdRef);
    wait_until(start + 18_100);
    expect_rule("refresh gap", mark);
    u_phy.check_refresh_gap = 0;
    u_phy.ref_expected = 0;
    u_phy.t_refi = 12_480;

    // Window: bank open at the acknowledge, command inside, acknowledge held
    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 7, 2);
    wait_until(start + 20);
    fork
      u_phy.phymstr_window(0, 20);
      begin
        wait (phymstr_ack === 1'b1);
        plan(u_phy.cyc + 2, RowPhase, CmdPre, 7);
      end
    join
    expect_rule("window banks", mark);
    expect_rule("window", mark);
    wait_until(u_phy.cyc + 20);

    // Window acknowledged inside tRFC and with a read burst still due
    mark = u_phy.demoted_rules.size();
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdRef);
    wait_until(start + 1);
    u_phy.phymstr_window(0, 10);
    expect_rule("window tRFC", mark);
    wait_until(u_phy.cyc + 150);
    mark = u_phy.demoted_rules.size();
    u_phy.delay_next_read(30);
    start = u_phy.cyc + 2;
    plan(start, RowPhase, CmdAct, 3, 1);
    plan(start + 8, RdPhase, CmdRd, 3, 0);
    plan(start + 12, RowPhase, CmdPre, 3);
    wait_until(start + 30);
    u_phy.phymstr_window(0, 10);
    expect_rule("window data", mark);
    wait_until(u_phy.cyc + 40);

    mark = u_phy.demoted_rules.size();
    responder_on = 0;
    @(u_phy.sampled);
    phyupd_ack <= 1'b1;
    @(u_phy.sampled);
    phyupd_ack <= 1'b0;
    wait_until(u_phy.cyc + 4);
    expect_rule("window", mark);

    // Acknowledge dropped while the request is high, then held after it fell
    mark = u_phy.demoted_rules.size();
    u_phy.phymstr_request(0);
    @(u_phy.sampled);
    phymstr_ack <= 1'b1;
    @(u_phy.sampled);
    phymstr_ack <= 1'b0;
    @(u_phy.sampled);
    @(u_phy.sampled);
    expect_rule("window", mark);
    if (u_phy.demoted_rules.size() != mark + 1) fail("acknowledge fall under the request");
    mark = u_phy.demoted_rules.size();
    phymstr_ack <= 1'b1;
    @(u_phy.sampled);
    expect_clean("acknowledge raised again under the request", mark);
    u_phy.phymstr_release();
    phymstr_ack <= 1'b0;
    wait_until(u_phy.cyc + 4);
    expect_rule("window", mark);
    responder_on = 1;

    u_phy.demote_errors = 0;
  endtask

  // Faults: flip, drop, delay, spurious
  task automatic faults();
    longint start = u_phy.cyc + 2;
    dram_addr_t loc;
    addr_t host;
    burst_t beats;
    bit written;
    int first_seen;
    int mark = u_phy.demoted_rules.size();

    u_phy.rd_phase_offset = 1;
    loc.bank = 4'd9;
    loc.row = 17'h00123;
    loc.col = 7'd5;
    for (int stream = 0; stream < 2; stream++) begin
      for (int hash = 0; hash < 2; hash++) begin
        u_phy.set_map(stream, hash, 1);
        host = u_phy.unmap_addr(loc);
        if (u_phy.map_addr(host) != loc)
          fail($sformatf("map round trip, stream %0d hash %0d", stream, hash));
      end
    end
    // Row-bank-column and streaming layouts by hand
    u_phy.set_map(0, 0, 1);
    if (u_phy.map_addr(28'h0000_6C5) != dram_addr_t'{bank: 4'b1101, row: 17'h0, col: 7'h45})
      fail("row-bank-column map");
    u_phy.set_map(1, 0, 1);
    if (u_phy.map_addr(28'h0000_6C5) != dram_addr_t'{bank: 4'b0111, row: 17'h0, col: 7'h31})
      fail("streaming map");
    u_phy.set_map(0, 1, 1);
    if (u_phy.map_addr(28'h0004_800) != dram_addr_t'{bank: 4'b0110, row: 17'h9, col: 7'h0})
      fail("hashed map");
    u_phy.set_map(1, 1, 1);
    host = u_phy.unmap_addr(loc);

    plan(start, RowPhase, CmdAct, loc.bank, loc.row);
    plan(start + 8, WrPhase, CmdWr, loc.bank, loc.col, pattern(77));
    wait_until(start + 20);
    u_phy.peek(host, beats, written);
    if (!written || beats !== pattern(77)) fail("peek after write");
    u_phy.flip(host, 6, 40'h80_0000_0001);
    first_seen = seen.size();
    plan(start + 30, RdPhase, CmdRd, loc.bank, loc.col);
    wait_until(start + 60);
    beats = pattern(77);
    beats[6] ^= 40'h80_0000_0001;
    if (seen.size() != first_seen + 1 || seen[first_seen].beats !== beats) fail("flipped burst");

    // Drop, then delay by three cycles
    first_seen = seen.size();
    u_phy.drop_next_read();
    start = u_phy.cyc + 2;
    plan(start, RdPhase, CmdRd, loc.bank, loc.col);
    wait_until(start + 30);
    if (seen.size() != first_seen) fail("dropped burst came back");
    u_phy.delay_next_read(3);
    start = u_phy.cyc + 2;
    plan(start, RdPhase, CmdRd, loc.bank, loc.col);
    wait_until(start + 30);
    if (seen.size() != first_seen + 1 ||
        seen[first_seen].first != 4 * (start + u_phy.rd_latency + 3) + 1)
      fail("delayed burst");

    // Spurious burst on the next cycle
    first_seen = seen.size();
    start = u_phy.cyc;
    u_phy.spurious_burst();
    wait_until(start + 5);
    if (seen.size() != first_seen + 1) fail("spurious burst");

    // A decoy from phase 2 of the due cycle, the own burst right behind it
    loc.col = 7'd6;
    u_phy.poke(u_phy.unmap_addr(loc), pattern(78));
    u_phy.window_next_read(1, 2, u_phy.unmap_addr(loc), 0, 2);
    first_seen = seen.size();
    start = u_phy.cyc + 2;
    plan(start, RdPhase, CmdRd, loc.bank, 7'd5);
    wait_until(start + 30);
    if (seen.size() != first_seen + 2 || seen[first_seen].beats !== pattern(78) ||
        seen[first_seen].first != 4 * (start + u_phy.rd_latency) + 2 ||
        seen[first_seen+1].beats !== beats ||
        seen[first_seen+1].first != 4 * (start + u_phy.rd_latency) + 6 ||
        u_phy.window_faults[$].due != start + u_phy.rd_latency)
      fail("decoy and own burst in one window");
    plan(u_phy.cyc + 2, RowPhase, CmdPrea);
    wait_until(u_phy.cyc + 30);
    expect_clean("faults", mark);
    u_phy.set_map(0, 0, 1);
  endtask

  // Windows with PHY refreshes, update window, request withdrawn at the bound
  task automatic windows();
    int mark = u_phy.demoted_rules.size();
    int refreshes = u_phy.n_phy_ref;
    int windows_before = u_phy.n_phymstr_windows;
    bit granted;
    u_phy.phy_ref_period = 200;
    u_phy.phymstr_window(3, 500);
    if (u_phy.n_phy_ref - refreshes != 3)
      fail($sformatf("%0d PHY refreshes in the training window, 3 expected",
                     u_phy.n_phy_ref - refreshes));
    if (u_phy.n_phymstr_windows - windows_before != 1) fail("training window not counted");
    // The PHY's last refresh has run out when the controller gets the bus back
    plan(u_phy.cyc + 1, RowPhase, CmdAct, 0, 3);
    plan(u_phy.cyc + 20, RowPhase, CmdPrea);
    wait_until(u_phy.cyc + 40);
    u_phy.phyupd_window(50);
    if (u_phy.n_phyupd_windows != 1) fail("update window not counted");
    responder_on = 0;
    u_phy.phymstr_request(0);
    u_phy.phymstr_wait_grant(granted, 10);
    @(u_phy.sampled);
    if (phymstr_req !== 1'b0) fail("request not withdrawn at the bound");
    if (granted) fail("request granted with the responder off");
    responder_on = 1;
    wait_until(u_phy.cyc + 10);
    expect_clean("windows", mark);
  endtask

  // APB: register port, error responses, initialization
  task automatic register_port();
    logic [31:0] data;
    bit err;
    u_apb.rd_expect(RegId, 32'h4D43_5331);
    u_apb.write(RegId, 32'h1, err);
    if (!err) fail("write to ID not refused");
    u_apb.read(12'hFFC, data, err);
    if (!err) fail("unmapped read not refused");
    u_apb.init_dram(CtrlReset | (1 << CtrlMapStream));
    u_apb.rd_expect(RegCtrl, CtrlReset | (1 << CtrlMapStream) | (1 << CtrlInitDone));
    if (u_phy.n_mrs != 7 || u_phy.n_zqcl != 1) fail("initialization did not reach the rank");
    if (u_phy.mode_reg[0] != 14'h0D50 || u_phy.mode_reg[2] != 14'h0028) fail("mode registers");
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    bank_unknown = 1;
  endtask

  task automatic bad_power_up();
    int mark = u_phy.demoted_rules.size();
    u_phy.demote_errors = 1;
    u_apb.cmdq_push(OpResetN, 1);
    u_apb.cmdq_push(OpWait, 10);
    u_apb.cmdq_push(OpCke, 1);
    u_apb.cmdq_push(OpWait, 10);
    u_apb.cmdq_push(OpZqcl);
    u_apb.cmdq_wait_done();
    expect_rule("power-up", mark);
    expect_rule("power-up tXPR", mark);
    if (u_phy.demoted_rules.size() - mark != 10)
      fail($sformatf("bad power-up: %0d violations, 10 expected (CKE, tXPR twice, seven MRS)",
                     u_phy.demoted_rules.size() - mark));
    u_phy.demote_errors = 0;
  endtask

  // A request held high over a reset must not be acknowledged afterwards
  task automatic stale_request();
    int mark = u_phy.demoted_rules.size();
    u_phy.demote_errors = 1;
    u_phy.phymstr_request(0);
    wait_until(u_phy.cyc + 10);
    if (phymstr_ack !== 1'b1) fail("stand-in did not acknowledge");
    odt_in_reset = 1;
    reset_block();
    odt_in_reset = 0;
    wait_until(u_phy.cyc + 20);
    expect_rule("reset outputs", mark);
    expect_rule("reset", mark);
    u_phy.phymstr_release();
    wait_until(u_phy.cyc + 5);
    u_phy.demote_errors = 0;
  endtask

  initial begin : main
    repeat (6) @(posedge clk);
    rst_n = 1'b1;
    register_port();
    for (int offset = 0; offset < NumPhases; offset++) traffic(offset);
    for (int offset = 0; offset < NumPhases; offset++) back_to_back(offset);
    faults();
    windows();
    violations();

    // Reset in the middle, a power-up with short waits and no MRS, then a
    // proper initialization
    precharge_all_and_settle();
    reset_block();
    bad_power_up();
    reset_block();
    u_apb.init_dram();
    traffic(2);
    stale_request();

    u_phy.report();
    if (u_phy.n_violations != u_phy.demoted_rules.size())
      fail($sformatf("%0d violations outside the demoted checks",
                     u_phy.n_violations - u_phy.demoted_rules.size()));
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin : watchdog
    repeat (300_000) @(posedge clk);
    $fatal(1, "watchdog: self-test did not finish");
  end

endmodule
