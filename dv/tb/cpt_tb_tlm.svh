// Reference model hookup: monitors and the task API described in cpt_tlm.sv

typedef struct {
  ddr_cmd_e    cmd;
  int unsigned bank;
  int unsigned row;
} tlm_cmd_t;

cpt_tlm_pkg::cpt_tlm       tlm_model;
bit                        tlm_on = 1'b0;
bit                        tlm_stale = 1'b1;
bit                        tlm_have_cmd = 1'b0;
logic [15:0]               tlm_code = '0;
int unsigned               tlm_spans = 0;
phex_t                     tlm_patch_image;
bit                        tlm_patch_loaded = 1'b0;
logic [31:0]               tlm_before[ResWords];
logic [31:0]               tlm_after[ResWords];
bit                        tlm_ref_owed = 1'b0;
logic [15:0]               tlm_err_before[NumErrClasses];

// What the monitors saw in the span
cpt_tlm_pkg::tlm_request_t tlm_requests[$];
int unsigned               tlm_mrs[$];
tlm_cmd_t                  tlm_cmds[$];
int unsigned               tlm_codes_seen[cpt_tlm_pkg::NumClasses][MaxBits][$];

bit                        tlm_mstr_q = 1'b0;
bit                        tlm_upd_q = 1'b0;
bit                        tlm_owned = 1'b0;
int                        tlm_mstr_open = -1;
int                        tlm_upd_open = -1;
bit                        tlm_mpr_mode = 1'b0;
logic [5:0]                tlm_port_q[cpt_tlm_pkg::NumClasses][MaxBits];

function automatic logic [5:0] tlm_port(int unsigned cls, int unsigned k);
  case (cls)
    PhyRdDq: return rd_dq_dly[k];
    PhyWrDq: return wr_dq_dly[k];
    PhyWrDqs: return wr_dqs_dly[k];
    PhyRdGate: return rd_gate_dly[k];
    default: return rd_vref[k];
  endcase
endfunction

function automatic int unsigned tlm_class_size(int unsigned cls);
  return (cls == PhyRdDq || cls == PhyWrDq) ? NumBits : NumLanes;
endfunction

function automatic string tlm_class_name(int unsigned cls);
  case (cls)
    PhyRdDq: return "rd_dq";
    PhyWrDq: return "wr_dq";
    PhyWrDqs: return "wr_dqs";
    PhyRdGate: return "rd_gate";
    default: return "rd_vref";
  endcase
endfunction

// Window handshakes, the block's commands on the PHY side and the code ports
always @(posedge clk) begin
  if (rst_n !== 1'b1 || phy_rst_n !== 1'b1) begin
    tlm_stale = 1'b1;
    tlm_patch_loaded = 1'b0;
  end
  if (tlm_on) begin
    if (tlm_owned) begin
      for (int p = 0; p < NumPhases; p++) begin
        automatic ddr_op_t op = decode(phy_cmd[p]);
        if (op.cmd == CmdDes || op.cmd == CmdNop) continue;
        tlm_cmds.push_back('{op.cmd, op.bank, op.row});
        if (op.cmd == CmdMrs) begin
          tlm_mrs.push_back((op.mr << 16) | op.value);
          if (op.mr == 3) tlm_mpr_mode = op.value[2];
        end
      end
    end
    if (wl_pulse === 1'b1) tlm_cmds.push_back('{CmdNop, 0, 0});

    // REF_OWED as any IRQ_STATUS read shows it
    if (psel && penable && pready === 1'b1 && !pwrite && paddr == RegIrqStatus && prdata[IrqRefOwed] === 1'b1) begin
      tlm_ref_owed = 1'b1;
    end

    if (phymstr_req === 1'b1 && !tlm_mstr_q) begin
      tlm_mstr_open = tlm_requests.size();
      tlm_requests.push_back('{(phymstr_type == 2'd0) ? WinTracking : WinTraining, 1'b0, 0, 1'b0});
    end
    if (phymstr_req === 1'b1 && tlm_mstr_open >= 0 && !tlm_requests[tlm_mstr_open].granted) begin
      tlm_requests[tlm_mstr_open].length++;
      if (phymstr_ack === 1'b1) tlm_requests[tlm_mstr_open].granted = 1'b1;
    end
    if (phymstr_req !== 1'b1 && tlm_mstr_q && tlm_mstr_open >= 0) begin
      tlm_requests[tlm_mstr_open].ended = 1'b1;
      tlm_mstr_open = -1;
    end

    if (phyupd_req === 1'b1 && !tlm_upd_q) begin
      tlm_upd_open = tlm_requests.size();
      tlm_requests.push_back('{WinUpdate, 1'b0, 0, 1'b0});
    end
    if (phyupd_req === 1'b1 && tlm_upd_open >= 0 && !tlm_requests[tlm_upd_open].granted) begin
      tlm_requests[tlm_upd_open].length++;
      if (phyupd_ack === 1'b1) tlm_requests[tlm_upd_open].granted = 1'b1;
    end
    if (phyupd_req !== 1'b1 && tlm_upd_q && tlm_upd_open >= 0) begin
      tlm_requests[tlm_upd_open].ended = 1'b1;
      tlm_upd_open = -1;
    end

    for (int c = 0; c < cpt_tlm_pkg::NumClasses; c++) begin
      for (int k = 0; k < tlm_class_size(c); k++) begin
        automatic logic [5:0] code = tlm_port(c, k);
        if (code !== tlm_port_q[c][k]) tlm_codes_seen[c][k].push_back(code);
        tlm_port_q[c][k] = code;
      end
    end
  end
  // The block owns the bus from the cycle after the acknowledge
  tlm_owned = (phymstr_req === 1'b1) && (tlm_owned || phymstr_ack === 1'b1);
  tlm_mstr_q = (phymstr_req === 1'b1);
  tlm_upd_q = (phyupd_req === 1'b1);
end

// Result RAM word through the window. A word that no job has written reads unknown, which
// is kept as such.
task automatic tlm_read_result(int unsigned index, output logic [31:0] data);
  bit err;
  bit timed_out;
  u_apb.access(1'b0, RegResultBase + 16'(index * 4), '0, 4'h0, data, err, timed_out);
  if (err || timed_out) tb_fail($sformatf("reference model: result window read 0x%02h failed", index));
endtask

// New model at the idle wait that follows a reset
task automatic tlm_start();
  logic [31:0] rom_image[RomWords];
  tlm_model = new(NumLanes, PatchEnable);
  $readmemh($sformatf("%s/rom.hex", ucode_dir), rom_image);
  foreach (rom_image[k]) tlm_model.rom[k] = rom_image[k];
  if (tlm_patch_loaded) tlm_model.load_patch(tlm_patch_image);
  void'(tlm_model.run());
  if (tlm_model.errors != 0 || !tlm_model.waiting) begin
    tb_fail($sformatf("reference model: no idle wait after reset (%s)", tlm_model.last_error));
  end
  tlm_stale = 1'b0;
endtask

// The patch that the last swap made active
task automatic tlm_set_patch(phex_t image);
  tlm_patch_image = image;
  tlm_patch_loaded = 1'b1;
  if (tlm_model != null && !tlm_stale) tlm_model.load_patch(image);
endtask

// Registers, codes and result RAM the span starts from, then the monitors
task automatic tlm_begin(bit have_cmd, int unsigned code);
  logic [31:0] data;
  logic [31:0] ctrl;
  logic [31:0] bound;
  logic [31:0] bursts;
  logic [31:0] hysteresis;
  if (tlm_model == null || tlm_stale) tlm_start();
  u_apb.read(RegIrqStatus, data);
  tlm_ref_owed = data[IrqRefOwed];
  for (int c = 1; c < NumErrClasses; c++) begin
    u_apb.read(RegErrCount0 + 16'(4 * c), data);
    tlm_err_before[c] = data[15:0];
  end
  for (int k = 0; k < 16; k++) begin
    u_apb.read(RegParam0 + 16'(4 * k), data);
    tlm_model.params[k] = data;
  end
  u_apb.read(RegRetryLimit, data);
  tlm_model.retry_limit = data;
  u_apb.read(RegErrLimit, data);
  tlm_model.err_limit = data;
  u_apb.read(RegCtrl, ctrl);
  u_apb.read(RegTrackGrantBound, bound);
  u_apb.read(RegTrackProbeBursts, bursts);
  u_apb.read(RegTrackHysteresis, hysteresis);
  tlm_model.track_cfg = {bound[15:0], bursts[7:0], hysteresis[3:0], 3'b000, ctrl[1]};
  tlm_model.redirects = 1'b0;
  if (PatchEnable) begin
    u_apb.read(PatchStatus, data);
    tlm_model.redirects = data[9];
    u_apb.read(PatchActiveVersion, data);
    if (data != 0 && !tlm_patch_loaded) tb_fail("reference model: a patch is active, but not known to the model");
  end
  for (int i = 0; i < ResWords; i++) begin
    tlm_read_result(i, tlm_before[i]);
    tlm_model.results[i] = tlm_before[i];
  end
  for (int c = 0; c < cpt_tlm_pkg::NumClasses; c++) begin
    for (int k = 0; k < MaxBits; k++) begin
      logic [5:0] code = (k < tlm_class_size(c)) ? tlm_port(c, k) : 6'd0;
      tlm_model.codes[c][k] = code;
      tlm_port_q[c][k] = code;
      tlm_codes_seen[c][k].delete();
    end
  end
  tlm_model.begin_span();
  tlm_requests.delete();
  tlm_mrs.delete();
  tlm_cmds.delete();
  tlm_mstr_open = -1;
  tlm_upd_open = -1;
  tlm_have_cmd = have_cmd;
  tlm_code = 16'(code);
  tlm_on = 1'b1;
endtask

task automatic tlm_expect_job(int unsigned code);
  tlm_begin(1'b1, code);
endtask

task automatic tlm_expect_idle();
  tlm_begin(1'b0, 0);
endtask

// Predicted DRAM commands and groups in order within the ones seen. The command
// engine's own refresh, precharge and activate traffic and the sweeps' bursts are
// seen as well, so this is a subsequence check only.
function automatic int unsigned tlm_match_commands(string tag);
  int unsigned at = 0;
  int unsigned checked = 0;
  bit mpr = 1'b0;
  foreach (tlm_model.log[i]) begin
    cpt_tlm_pkg::tlm_write_t entry = tlm_model.log[i];
    ddr_cmd_e want;
    int unsigned count = 1;
    int unsigned bank = 0;
    bit any_bank = 1'b1;
    if (entry.kind == cpt_tlm_pkg::TxDcmd) begin
      case (entry.addr)
        DcmdAct: want = CmdAct;
        DcmdPre: want = CmdPre;
        DcmdPreAll: want = CmdPreAll;
        default: want = CmdRef;
      endcase
      bank = entry.data[31:28];
      any_bank = (want == CmdPreAll || want == CmdRef);
    end else if (entry.kind == cpt_tlm_pkg::TxGroup) begin
      case (entry.addr[1:0])
        GrpRead, GrpMpr: want = CmdRd;
        GrpWrite: want = CmdWr;
        default: want = CmdNop;
      endcase
      count = entry.data[7:0];
    end else begin
      continue;
    end
    checked++;
    while (count != 0 && at < tlm_cmds.size()) begin
      if (tlm_cmds[at].cmd == want && (any_bank || tlm_cmds[at].bank == bank)) count--;
      at++;
    end
    if (count != 0) begin
      tb_fail($sformatf("%sreference model: %s predicted (entry %0d), not found in order on the command port", tag,
                        cmd_name(want), i));
      break;
    end
  end
  return checked;
endfunction

// Result words of lane l that a training command writes (microcode document)
function automatic void tlm_lane_words(int unsigned code, int unsigned lane, ref int unsigned words[$]);
  bit [4:0] stages = (code == 5) ? 5'b11110 : (code >= 1 && code <= 4) ? 5'(1 << code) : 5'b0;
  if (stages[1]) words.push_back(cpt_tlm_pkg::ResWlBase + lane);
  if (stages[2]) words.push_back(cpt_tlm_pkg::ResRgBase + lane);
  if (stages[3]) begin
    words.push_back(cpt_tlm_pkg::ResReLane + lane);
    for (int b = 0; b < LaneBits; b++) words.push_back(cpt_tlm_pkg::ResReBit + LaneBits * lane + b);
  end
  if (stages[4]) begin
    words.push_back(cpt_tlm_pkg::ResWeLane + lane);
    for (int b = 0; b < LaneBits; b++) words.push_back(cpt_tlm_pkg::ResWeBit + LaneBits * lane + b);
  end
endfunction

// Run the span in the model and compare it with the observations
task automatic tlm_check(string what = "");
  string       tag = (what == "") ? "" : {what, ": "};
  logic [31:0] status;
  logic [31:0] ucode_irq;
  int unsigned mrs_predicted[$];
  int          last_status = -1;
  int          last_irq = -1;
  int unsigned settings = 0;
  int unsigned results = 0;
  int unsigned releases = 0;
  int unsigned granted = 0;
  int unsigned commands;
  bit          written[ResWords];
  logic [31:0] data;
  longint      start;
  if (!tlm_on) begin
    tb_fail({tag, "reference model: tlm_check without tlm_expect_job"});
    return;
  end

  // Let an open request or window end first
  start = cycles;
  while ((phymstr_req === 1'b1 || phyupd_req === 1'b1) && cycles - start < 20000) wait_cycles(1);
  wait_cycles(2);
  tlm_on = 1'b0;
  if (phymstr_req === 1'b1 || phyupd_req === 1'b1) tb_fail({tag, "reference model: a window request is still high"});

  for (int i = 0; i < ResWords; i++) begin
    tlm_read_result(i, tlm_after[i]);
    tlm_model.seen[i] = tlm_after[i];
  end
  u_apb.read(RegStatus, status);
  u_apb.read(RegUcodeIrq, ucode_irq);
  u_apb.read(RegIrqStatus, data);
  if (data[IrqRefOwed]) tlm_ref_owed = 1'b1;

  foreach (tlm_requests[i]) granted += tlm_requests[i].granted;
  tlm_model.requests = tlm_requests;
  tlm_model.mrs_seen = tlm_mrs;
  tlm_model.refowed_possible = tlm_ref_owed;
  tlm_model.run_span(tlm_have_cmd, tlm_code);
  tlm_spans++;

  foreach (tlm_model.mismatches[i]) tb_fail($sformatf("%sreference model: %s", tag, tlm_model.mismatches[i]));

  // Detected errors: counts by class, and the class and PC of the last one
  foreach (tlm_model.detected[i]) begin
    $display("[tb] %sreference model: error class %0d at 0x%03h predicted (%s)", tag, tlm_model.detected[i].cls,
             tlm_model.detected[i].pc, tlm_model.detected[i].msg);
  end
  if (tlm_model.errors > cpt_tlm_pkg::MaxSpanErrors) tb_fail($sformatf("%sreference model: more than %0d errors, the model gave up",
                                                                      tag, cpt_tlm_pkg::MaxSpanErrors));
  for (int c = 1; c < NumErrClasses; c++) begin
    int unsigned predicted = 0;
    foreach (tlm_model.detected[i]) if (tlm_model.detected[i].cls == c) predicted++;
    u_apb.read(RegErrCount0 + 16'(4 * c), data);
    if (data[15:0] - tlm_err_before[c] != 16'(predicted)) begin
      tb_fail($sformatf("%sreference model: %0d errors of class %0d in the span, %0d predicted%s", tag,
                        data[15:0] - tlm_err_before[c], c, predicted,
                        (predicted != 0) ? "" : $sformatf(" (last model error: %s)", tlm_model.last_error)));
    end
  end
  if (tlm_model.detected.size() != 0) begin
    cpt_tlm_pkg::tlm_error_t last = tlm_model.detected[$];
    u_apb.read(RegErrLast, data);
    if (!data[31] || data[3:0] != 4'(last.cls) || data[27:16] != last.pc) begin
      tb_fail($sformatf("%sreference model: ERR_LAST class %0d PC 0x%03h, predicted class %0d PC 0x%03h", tag,
                        data[3:0], data[27:16], last.cls, last.pc));
    end
  end
  if (PatchEnable) begin
    u_apb.read(PatchStatus, data);
    if (data[9] != tlm_model.redirects) begin
      tb_fail($sformatf("%sreference model: redirects %0s, predicted %0s", tag, data[9] ? "on" : "off",
                        tlm_model.redirects ? "on" : "off"));
    end
  end

  foreach (written[a]) written[a] = 1'b0;
  foreach (tlm_model.log[i]) begin
    case (tlm_model.log[i].kind)
      cpt_tlm_pkg::TxMrs: mrs_predicted.push_back((tlm_model.log[i].addr << 16) | tlm_model.log[i].data[13:0]);
      cpt_tlm_pkg::TxStatus: last_status = int'(tlm_model.log[i].data[15:0]);
      cpt_tlm_pkg::TxIrq: last_irq = int'(tlm_model.log[i].data);
      cpt_tlm_pkg::TxSetting: settings++;
      cpt_tlm_pkg::TxResult: begin
        written[tlm_model.log[i].addr] = 1'b1;
        results++;
      end
      cpt_tlm_pkg::TxRelease: if (tlm_model.log[i].addr != WinNone) releases++;
      default: ;
    endcase
  end

  // Mode-register writes, exactly and in order
  if (mrs_predicted.size() != tlm_mrs.size()) begin
    tb_fail($sformatf("%sreference model: %0d mode-register writes predicted, %0d seen", tag, mrs_predicted.size(),
                      tlm_mrs.size()));
  end
  for (int i = 0; i < mrs_predicted.size() && i < tlm_mrs.size(); i++) begin
    if (mrs_predicted[i] != tlm_mrs[i]) begin
      tb_fail($sformatf("%sreference model: MRS %0d is MR%0d 0x%04h, predicted MR%0d 0x%04h", tag, i,
                        tlm_mrs[i] >> 16, tlm_mrs[i] & 16'hFFFF, mrs_predicted[i] >> 16,
                        mrs_predicted[i] & 16'hFFFF));
      break;
    end
  end
  commands = tlm_match_commands(tag);

  // Releases: every granted window ends with a predicted release
  if (releases != granted) begin
    tb_fail($sformatf("%sreference model: %0d windows granted, %0d releases predicted", tag, granted, releases));
  end

  // Result RAM: predicted words, and every other word unchanged
  for (int a = 0; a < ResWords; a++) begin
    if (written[a] && tlm_after[a] !== tlm_model.results[a]) begin
      tb_fail($sformatf("%sreference model: result[0x%02h] 0x%08h, predicted 0x%08h", tag, a, tlm_after[a],
                        tlm_model.results[a]));
    end
    if (!written[a] && tlm_after[a] !== tlm_before[a]) begin
      tb_fail($sformatf("%sreference model: result[0x%02h] changed from 0x%08h to 0x%08h, no write predicted", tag,
                        a, tlm_before[a], tlm_after[a]));
    end
  end

  // A lane outside the mask, or one the build lacks, keeps its old words. The model
  // runs the ROM as it is, so this rule of the job is checked on its own.
  if (tlm_have_cmd) begin
    logic [31:0] mask = tlm_model.params[ParamLaneMask] & ((32'd1 << NumLanes) - 1);
    bit waived = $test$plusargs("TLM_WAIVE_LANE_WORDS");
    for (int l = 0; l < MaxLanes; l++) begin
      int unsigned words[$];
      if (mask[l]) continue;
      tlm_lane_words(tlm_code, l, words);
      foreach (words[i]) begin
        if (tlm_after[words[i]] !== tlm_before[words[i]]) begin
          string msg = $sformatf("%sresult[0x%02h] of lane %0d outside the mask 0x%02h changed from 0x%08h to 0x%08h",
                                 tag, words[i], l, mask, tlm_before[words[i]], tlm_after[words[i]]);
          if (waived) tb_note({msg, " (waived by +TLM_WAIVE_LANE_WORDS, a known issue)"});
          else tb_fail(msg);
        end
      end
    end
  end

  // Status and interrupt-cause words
  if (last_status >= 0 && status[15:0] != 16'(last_status)) begin
    tb_fail($sformatf("%sreference model: STATUS 0x%04h, predicted 0x%04h", tag, status[15:0], last_status));
  end
  if (last_irq >= 0 && ucode_irq != 32'(last_irq)) begin
    tb_fail($sformatf("%sreference model: UCODE_IRQ 0x%0h, predicted 0x%0h", tag, ucode_irq, last_irq));
  end

  // Setting writes as the codes changed at the ports. A class that no sweep or
  // tracking pass moved must change exactly as predicted; in a swept class the
  // predicted values must appear in order among the sweep's trial codes. Tracking
  // moves read DQ and gate codes by its own votes, so those are taken from the ports.
  for (int c = 0; c < cpt_tlm_pkg::NumClasses; c++) begin
    for (int k = 0; k < tlm_class_size(c); k++) begin
      int unsigned at = 0;
      bit ok = 1'b1;
      if (tlm_model.swept[c]) begin
        foreach (tlm_model.code_log[c][k][i]) begin
          while (at < tlm_codes_seen[c][k].size() && tlm_codes_seen[c][k][at] != tlm_model.code_log[c][k][i]) at++;
          if (at >= tlm_codes_seen[c][k].size()) ok = 1'b0;
          at++;
        end
      end else begin
        ok = (tlm_codes_seen[c][k].size() == tlm_model.code_log[c][k].size());
        foreach (tlm_model.code_log[c][k][i]) begin
          if (ok && tlm_codes_seen[c][k][i] != tlm_model.code_log[c][k][i]) ok = 1'b0;
        end
      end
      if (!ok) begin
        tb_fail($sformatf("%sreference model: %s[%0d] took %0d values at the port, %0d predicted in order%s", tag,
                          tlm_class_name(c), k, tlm_codes_seen[c][k].size(), tlm_model.code_log[c][k].size(),
                          tlm_model.swept[c] ? " among them" : ""));
      end
      if (tlm_model.tracked && (c == PhyRdDq || c == PhyRdGate)) begin
        tlm_model.codes[c][k] = tlm_port(c, k);
      end else if (tlm_port(c, k) !== tlm_model.codes[c][k]) begin
        tb_fail($sformatf("%sreference model: %s[%0d] is %0d at the port, predicted %0d", tag, tlm_class_name(c), k,
                          tlm_port(c, k), tlm_model.codes[c][k]));
      end
    end
  end

  $display("[tb] %sreference model: %0d steps (%0d from the overlay), %0d errors, %0d MRS, %0d DRAM commands and groups, %0d setting writes, %0d result writes, %0d window requests, %0d sweeps, %0d paybacks%s",
           tag, tlm_model.steps - tlm_model.span_steps, tlm_model.overlay_steps - tlm_model.span_overlay_steps,
           tlm_model.detected.size(),
           mrs_predicted.size(), commands, settings, results,
           tlm_requests.size(), tlm_model.sweeps[0] + tlm_model.sweeps[1] + tlm_model.sweeps[2] + tlm_model.sweeps[3],
           tlm_model.paybacks, tlm_model.tracked ? ", read codes after tracking taken from the ports" : "");
endtask
