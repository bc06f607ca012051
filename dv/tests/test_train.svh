// Training jobs, tracking under drift, update windows and the refresh hold

localparam int unsigned JobReadEye = 3;
localparam int unsigned JobWriteEye = 4;
localparam int unsigned JobFull = 5;
localparam int unsigned JobApply = 7;

localparam int unsigned ResGate = 8'h08;
localparam int unsigned ResReadVref = 8'h10;
localparam int unsigned ResWriteVrefLane = 8'h18;
localparam int unsigned ResWriteVref = 8'h1D;
localparam int unsigned ResMr6 = 8'h1E;
localparam int unsigned ResReadEye = 8'h20;
localparam int unsigned ResWriteEye = 8'h48;
localparam int unsigned ResVrefScan = 8'h70;
localparam int unsigned ResVrefRepeat = 8'h80;

localparam int unsigned ParamApply0 = 11;

// Default sweeps of the microcode (PARAM11, PARAM12 and PARAM13 at zero)
localparam int ReadVrefFirst = 2;
localparam int ReadVrefStep = 4;
localparam int WriteVrefFirst = 8;
localparam int WriteVrefStep = 2;
localparam int VrefSteps = 16;
localparam int GateMargin = 4;

// Targets of the specification
localparam longint TrainBudget = 2000000;
localparam int TrackTolerance = 2;
localparam int unsigned TrackWindowLimit = 200;
localparam int unsigned DriftPeriod = 40000;

// Static training: a delay center or eye edge may sit one tap off the truth, because
// the model's edge tap passes a burst with a probability of one half and the center
// rounds down. A Vref choice may give an eye one tap narrower than the best step.
localparam int CenterTolerance = 1;

localparam int unsigned ErrRefreshClass = 11;

int unsigned train_bursts = 16;

// Loop bounds held in variables, so that Verilator does not unroll the loops around
// APB reads, which multiplies its build time
int unsigned lane_count = NumLanes;
int unsigned max_lane_count = MaxLanes;
int unsigned bits_per_lane = LaneBits;
int unsigned vref_step_count = VrefSteps;
int unsigned err_class_count = NumErrClasses;
int unsigned apply_rounds = 3;

function automatic int clip_tap(int tap);
  return (tap < 0) ? 0 : (tap > NumTaps - 1) ? NumTaps - 1 : tap;
endfunction

function automatic int tap_distance(int a, int b);
  return (a > b) ? a - b : b - a;
endfunction

// Realistic timing registers and the parameters of the training commands
task automatic train_bringup(bit traffic);
  int unsigned bursts;
  int unsigned latency;
  int unsigned settle_value;
  bringup(traffic);
  program_timing(default_timing());
  for (int k = ParamApply0; k < ParamApply0 + max_lane_count; k++) u_apb.write(RegParam0 + 16'(4 * k), 0);
  if ($value$plusargs("LATENCY=%d", latency)) begin
    if (!$value$plusargs("SETTLE=%d", settle_value)) settle_value = settle;
    program_phy_port(settle_value, cmd_phase, latency);
    $display("[tb] capture latency %0d, SETTLE %0d", latency, settle_value);
  end
  if ($value$plusargs("BURSTS=%d", bursts)) begin
    train_bursts = bursts;
    u_apb.write(RegParam0 + 16'(4 * ParamBursts), bursts);
    $display("[tb] %0d bursts per point", bursts);
  end
endtask

// Write a command and wait for the interrupt, counting cycles from the end of the write
task automatic train_command(int unsigned job, longint bound, output longint took, output bit seen);
  longint start;
  u_apb.write(RegCmd, job);
  start = cycles;
  wait_irq(bound, seen);
  took = cycles - start;
  if (!seen) tb_fail($sformatf("command %0d: no interrupt within %0d cycles", job, bound));
endtask

// A failed job has been reported already, and the checks of its results are left out
task automatic read_job_done(int unsigned job, output bit done);
  logic [31:0] status;
  u_apb.read(RegStatus, status);
  done = status[15:0] == 16'((StateDone << 8) | job);
  if (!done) $display("[tb] job %0d ended with STATUS[15:0] 0x%04h, its remaining results are not checked", job, status[15:0]);
endtask

// Gate: first passing tap plus the margin, against the window's center
task automatic check_gate_results(int unsigned lane_mask);
  logic [31:0] word;
  logic [31:0] reg_value;
  for (int l = 0; l < lane_count; l++) begin
    int truth = u_phy.true_gate_center(l);
    int placed;
    int expected;
    read_result(ResGate + l, word);
    u_apb.read(RegRdGate0 + 16'(4 * l), reg_value);
    placed = int'(word[31:26]);
    expected = int'(word[5:0]) + GateMargin;
    if (expected > NumTaps - 1) expected = NumTaps - 1;
    $display("[tb] lane %0d: gate result 0x%08h, first tap %0d, gate %0d, truth %0d", l, word, word[5:0],
             placed, truth);
    if (!lane_mask[l]) continue;
    if (!word[9]) tb_fail($sformatf("lane %0d: gate found no transition", l));
    if (placed != expected) tb_fail($sformatf("lane %0d: gate %0d is not first tap %0d plus the margin", l, placed, word[5:0]));
    if (tap_distance(placed, truth) > CenterTolerance) tb_fail($sformatf("lane %0d: gate %0d, true center %0d", l, placed, truth));
    if (truth < u_phy.gate_half && !word[6]) tb_fail($sformatf("lane %0d: gate open at tap 0 not flagged", l));
    if (truth > u_phy.gate_half && word[6]) tb_fail($sformatf("lane %0d: gate flagged at tap 0", l));
    if (reg_value[5:0] != word[31:26]) tb_fail($sformatf("lane %0d: RD_GATE %0d, result %0d", l, reg_value[5:0], placed));
    if (rd_gate_dly[l] != word[31:26]) tb_fail($sformatf("lane %0d: gate port code %0d, result %0d", l, rd_gate_dly[l], placed));
  end
endtask

// One bit's eye word against the true eye, clipped to the delay line. The code is
// placed at the center of the clipped bounds.
function automatic int check_eye(string what, int b, logic [31:0] word, int center, int half);
  int left = int'(word[5:0]);
  int right = int'(word[13:8]);
  int placed = int'(word[31:26]);
  int true_left = clip_tap(center - half);
  int true_right = clip_tap(center + half);
  int expected = (true_left + true_right) / 2;
  int bad = 0;
  if (!word[18]) begin
    tb_fail($sformatf("%s bit %0d: no window found", what, b));
    return 1;
  end
  if (tap_distance(left, true_left) > CenterTolerance || tap_distance(right, true_right) > CenterTolerance) begin
    tb_fail($sformatf("%s bit %0d: window %0d..%0d, true %0d..%0d (center %0d, half %0d)", what, b, left, right,
                      true_left, true_right, center, half));
    bad++;
  end
  if (placed != (left + right) / 2) begin
    tb_fail($sformatf("%s bit %0d: code %0d is not the center of %0d..%0d", what, b, placed, left, right));
    bad++;
  end
  if (tap_distance(placed, expected) > CenterTolerance) begin
    tb_fail($sformatf("%s bit %0d: code %0d, expected %0d (truth %0d)", what, b, placed, expected, center));
    bad++;
  end
  if (center < half && !word[16]) begin
    tb_fail($sformatf("%s bit %0d: eye open at tap 0 not flagged", what, b));
    bad++;
  end
  if (center > half && word[16]) begin
    tb_fail($sformatf("%s bit %0d: flagged at tap 0", what, b));
    bad++;
  end
  if (NumTaps - 1 - center < half && !word[17]) begin
    tb_fail($sformatf("%s bit %0d: eye open at the last tap not flagged", what, b));
    bad++;
  end
  if (NumTaps - 1 - center > half && word[17]) begin
    tb_fail($sformatf("%s bit %0d: flagged at the last tap", what, b));
    bad++;
  end
  return bad;
endfunction

// Read eye: the lane's Vref code, then every bit's window at that code
task automatic check_read_results(int unsigned lane_mask);
  logic [31:0] word;
  logic [31:0] reg_value;
  int clipped = 0;
  for (int l = 0; l < lane_count; l++) begin
    int code;
    int best = 0;
    int best_code = 0;
    int narrowest = NumTaps;
    read_result(ResReadVref + l, word);
    u_apb.read(RegRdVref0 + 16'(4 * l), reg_value);
    code = int'(word[5:0]);
    for (int k = 0; k < VrefSteps; k++) begin
      if (u_phy.rd_half(l, ReadVrefFirst + k * ReadVrefStep) > best) begin
        best = u_phy.rd_half(l, ReadVrefFirst + k * ReadVrefStep);
        best_code = ReadVrefFirst + k * ReadVrefStep;
      end
    end
    $display("[tb] lane %0d: read Vref result 0x%08h, code %0d (half eye %0d), truth %0d, best step %0d (half eye %0d)",
             l, word, code, u_phy.rd_half(l, code), u_phy.true_rd_vref(l), best_code, best);
    if (!lane_mask[l]) continue;
    if (!word[16]) tb_fail($sformatf("lane %0d: read Vref found no window", l));
    if ((code - ReadVrefFirst) % ReadVrefStep != 0) tb_fail($sformatf("lane %0d: read Vref %0d is no step of the sweep", l, code));
    if (u_phy.rd_half(l, code) < best - CenterTolerance) begin
      tb_fail($sformatf("lane %0d: read Vref %0d gives a half eye of %0d, step %0d gives %0d", l, code,
                        u_phy.rd_half(l, code), best_code, best));
    end
    if (reg_value[5:0] != word[5:0]) tb_fail($sformatf("lane %0d: RD_VREF %0d, result %0d", l, reg_value[5:0], code));
    if (rd_vref[l] != word[5:0]) tb_fail($sformatf("lane %0d: Vref port code %0d, result %0d", l, rd_vref[l], code));
    for (int k = 0; k < bits_per_lane; k++) begin
      int b = l * LaneBits + k;
      logic [31:0] bit_word;
      read_result(ResReadEye + b, bit_word);
      u_apb.read(RegRdDq0 + 16'(4 * b), reg_value);
      if (check_eye("read eye", b, bit_word, u_phy.true_rd_center(b), u_phy.rd_half(l, rd_vref[l])) != 0 ||
          bit_word[16] || bit_word[17]) begin
        $display("[tb] bit %0d: read eye 0x%08h, %0d..%0d code %0d, truth %0d half %0d", b, bit_word,
                 bit_word[5:0], bit_word[13:8], bit_word[31:26], u_phy.true_rd_center(b),
                 u_phy.rd_half(l, rd_vref[l]));
      end
      if (bit_word[16] || bit_word[17]) clipped++;
      if (int'(bit_word[13:8]) - int'(bit_word[5:0]) < narrowest) narrowest = int'(bit_word[13:8]) - int'(bit_word[5:0]);
      if (reg_value[5:0] != bit_word[31:26]) tb_fail($sformatf("bit %0d: RD_DQ %0d, result %0d", b, reg_value[5:0], bit_word[31:26]));
      if (rd_dq_dly[b] != bit_word[31:26]) tb_fail($sformatf("bit %0d: read DQ port code %0d, result %0d", b, rd_dq_dly[b], bit_word[31:26]));
    end
    $display("[tb] lane %0d: smallest read window %0d in the result word, right - left %0d", l, word[14:8], narrowest);
    if (int'(word[14:8]) != narrowest && int'(word[14:8]) != narrowest + 1) begin
      tb_fail($sformatf("lane %0d: smallest read window %0d, bit results give %0d", l, word[14:8], narrowest));
    end
  end
  $display("[tb] read eye: %0d bit windows clipped at an end of the delay line", clipped);
endtask

// Write eye: the chosen VrefDQ, its scan, the MR6 left in the DRAM and every bit's window
task automatic check_write_results(int unsigned lane_mask);
  logic [31:0] word;
  logic [31:0] reg_value;
  logic [31:0] mr6_word;
  int chosen;
  int best = 0;
  int best_value = 0;
  int expected_mr6;
  read_result(ResWriteVref, word);
  read_result(ResMr6, mr6_word);
  chosen = int'(word[5:0]);
  for (int k = 0; k < VrefSteps; k++) begin
    if (u_phy.wr_half_at(WriteVrefFirst + k * WriteVrefStep) > best) begin
      best = u_phy.wr_half_at(WriteVrefFirst + k * WriteVrefStep);
      best_value = WriteVrefFirst + k * WriteVrefStep;
    end
  end
  $display("[tb] VrefDQ result 0x%08h: value %0d (half eye %0d), truth %0d, best step %0d (half eye %0d), MR6 word 0x%04h",
           word, chosen, u_phy.wr_half_at(chosen), u_phy.true_dram_vref(), best_value, best, mr6_word);
  if ((chosen - WriteVrefFirst) % WriteVrefStep != 0) tb_fail($sformatf("VrefDQ %0d is no step of the sweep", chosen));
  if (u_phy.wr_half_at(chosen) < best - CenterTolerance) begin
    tb_fail($sformatf("VrefDQ %0d gives a half eye of %0d, step %0d gives %0d", chosen, u_phy.wr_half_at(chosen),
                      best_value, best));
  end
  if (word[20:16] != 5'(lane_mask)) tb_fail($sformatf("VrefDQ lanes with a window 0x%02h, mask 0x%02h", word[20:16], lane_mask));

  // MR6 as the DRAM holds it: tCCD_L and upper bits from PARAM6, range 0, training off
  expected_mr6 = (int'(mr_values[6]) & 16'h3F00) | chosen;
  if (mr6_word[13:0] != 14'(expected_mr6)) tb_fail($sformatf("MR6 result word 0x%04h, expected 0x%04h", mr6_word, expected_mr6));
  if (u_phy.u_rank.mr[6] != 14'(expected_mr6)) begin
    tb_fail($sformatf("DRAM MR6 0x%04h, expected 0x%04h", u_phy.u_rank.mr[6], expected_mr6));
  end

  // Scan of the sixteen steps and the repeat pass
  for (int k = 0; k < vref_step_count; k++) begin
    logic [31:0] scan;
    int value = WriteVrefFirst + k * WriteVrefStep;
    int half = u_phy.wr_half_at(value);
    int narrowest = NumTaps;
    read_result(ResVrefScan + k, scan);
    for (int b = 0; b < NumBits; b++) begin
      int span;
      if (!lane_mask[b/LaneBits]) continue;
      span = clip_tap(u_phy.true_wr_center(b) + half) - clip_tap(u_phy.true_wr_center(b) - half);
      if (span < narrowest) narrowest = span;
    end
    $display("[tb] VrefDQ step %0d: 0x%08h value %0d window %0d, true smallest window %0d", k, scan, scan[5:0],
             scan[14:8], narrowest);
    if (scan[5:0] != 6'(value)) tb_fail($sformatf("VrefDQ scan %0d: value %0d, expected %0d", k, scan[5:0], value));
    if (half >= 2 && tap_distance(int'(scan[14:8]), narrowest) > 2) begin
      tb_fail($sformatf("VrefDQ scan %0d: smallest window %0d, truth %0d", k, scan[14:8], narrowest));
    end
  end
  read_result(ResVrefRepeat, word);
  $display("[tb] VrefDQ repeat pass: 0x%08h", word);
  if (word[5:0] != 6'(chosen)) tb_fail($sformatf("VrefDQ repeat pass value %0d, chosen %0d", word[5:0], chosen));

  for (int l = 0; l < lane_count; l++) begin
    int narrowest = NumTaps;
    if (!lane_mask[l]) continue;
    read_result(ResWriteVrefLane + l, word);
    if (!word[16]) tb_fail($sformatf("lane %0d: VrefDQ lane result 0x%08h without a window", l, word));
    for (int k = 0; k < bits_per_lane; k++) begin
      int b = l * LaneBits + k;
      logic [31:0] bit_word;
      read_result(ResWriteEye + b, bit_word);
      u_apb.read(RegWrDq0 + 16'(4 * b), reg_value);
      if (check_eye("write eye", b, bit_word, u_phy.true_wr_center(b), u_phy.wr_half_at(chosen)) != 0 ||
          bit_word[16] || bit_word[17]) begin
        $display("[tb] bit %0d: write eye 0x%08h, %0d..%0d code %0d, truth %0d half %0d", b, bit_word,
                 bit_word[5:0], bit_word[13:8], bit_word[31:26], u_phy.true_wr_center(b), u_phy.wr_half_at(chosen));
      end
      if (int'(bit_word[13:8]) - int'(bit_word[5:0]) < narrowest) narrowest = int'(bit_word[13:8]) - int'(bit_word[5:0]);
      if (reg_value[5:0] != bit_word[31:26]) tb_fail($sformatf("bit %0d: WR_DQ %0d, result %0d", b, reg_value[5:0], bit_word[31:26]));
      if (wr_dq_dly[b] != bit_word[31:26]) tb_fail($sformatf("bit %0d: write DQ port code %0d, result %0d", b, wr_dq_dly[b], bit_word[31:26]));
    end
    $display("[tb] lane %0d: VrefDQ lane result 0x%08h, right - left of its bits at least %0d", l, word, narrowest);
    if (int'(word[14:8]) != narrowest && int'(word[14:8]) != narrowest + 1) begin
      tb_fail($sformatf("lane %0d: smallest write window %0d, bit results give %0d", l, word[14:8], narrowest));
    end
  end
endtask

// DRAM modes after training: the firmware's MR0 to MR5 and the trained MR6
task automatic check_trained_modes();
  for (int k = 0; k < 6; k++) begin
    if (u_phy.u_rank.mr_written[k] && u_phy.u_rank.mr[k] != mr_values[k]) begin
      tb_fail($sformatf("MR%0d = 0x%04h after the job, firmware value 0x%04h", k, u_phy.u_rank.mr[k], mr_values[k]));
    end
  end
  if (u_phy.u_rank.wl_mode_o || u_phy.u_rank.mpr_mode_o || u_phy.u_rank.vref_train_o) tb_fail("DRAM left in a training mode");
endtask

// Window count and lengths against the controller model. The length registers are
// 16 bits wide, so a training window past 65,535 cycles is only reported.
task automatic check_train_windows();
  logic [31:0] count;
  logic [31:0] last;
  logic [31:0] longest;
  int unsigned windows = u_mc.windows[0] + u_mc.windows[1] + u_mc.windows[2];
  u_apb.read(RegWinCount, count);
  u_apb.read(RegWinLenLast, last);
  u_apb.read(RegWinLenMax, longest);
  $display("[tb] WIN_COUNT %0d, WIN_LEN_LAST %0d, WIN_LEN_MAX %0d; controller: %0d windows, last %0d, longest %0d",
           count, last, longest, windows, u_mc.win_len_last, u_mc.win_len_max);
  if (count[15:0] != 16'(windows)) tb_fail($sformatf("WIN_COUNT %0d, controller saw %0d windows", count, windows));
  if (u_mc.win_len_last < 65535 && tap_distance(int'(last[15:0]), int'(u_mc.win_len_last)) > 1) begin
    tb_fail($sformatf("WIN_LEN_LAST %0d, controller measured %0d", last[15:0], u_mc.win_len_last));
  end
  if (u_mc.win_len_max < 65535 && tap_distance(int'(longest[15:0]), int'(u_mc.win_len_max)) > 1) begin
    tb_fail($sformatf("WIN_LEN_MAX %0d, controller measured %0d", longest[15:0], u_mc.win_len_max));
  end
  if (u_mc.releases_checked < u_mc.windows[0] + u_mc.windows[1]) begin
    tb_fail($sformatf("%0d releases checked for %0d PHY-master windows", u_mc.releases_checked,
                      u_mc.windows[0] + u_mc.windows[1]));
  end
endtask

// Refresh in the held modes: each mode lasted past tREFI, so refreshes were owed in it.
// Sweeps of fewer than 16 bursts per point are too short for that.
task automatic check_held_modes(bit leveling, bit mpr, bit vref);
  bit expected[3];
  string names[3] = '{"write leveling", "MPR", "VrefDQ training"};
  expected = '{leveling, mpr, vref};
  if (train_bursts < wl_bursts) begin
    $display("[tb] %0d bursts per point: refresh across tREFI in the held modes is not checked", train_bursts);
    expected = '{1'b0, 1'b0, 1'b0};
  end
  for (int k = 0; k < 3; k++) begin
    $display("[tb] %s mode: entered %0d times, longest stay %0d cycles, tREFI %0d", names[k],
             u_phy.u_rank.mode_entries[k], u_phy.u_rank.longest_mode[k], timing.t_refi);
    if (expected[k] && u_phy.u_rank.longest_mode[k] <= timing.t_refi) begin
      tb_fail($sformatf("%s mode never lasted past tREFI, so refresh in it is untested", names[k]));
    end
  end
  $display("[tb] refresh: %0d REF, %0d by the block, longest gap while the block owned the bus %0d cycles (9 tREFI = %0d)",
           u_phy.u_rank.refreshes, u_phy.u_rank.block_refreshes, u_phy.u_rank.max_ref_gap_owned, 9 * timing.t_refi);
endtask

task automatic check_train_common();
  logic [31:0] word;
  read_result(ResProgress, word);
  if (word != 0) tb_fail($sformatf("progress record 0x%08h after the job", word));
  check_no_errors();
  check_train_windows();
  if (u_phy.captures != u_phy.pulses + u_phy.reads + u_phy.mpr_reads) begin
    tb_fail($sformatf("%0d captures for %0d pulses and reads", u_phy.captures, u_phy.pulses + u_phy.reads + u_phy.mpr_reads));
  end
  $display("[tb] traffic: %0d pulses, %0d reads, %0d MPR reads, %0d writes, %0d code changes, min SETTLE gap %0d",
           u_phy.pulses, u_phy.reads, u_phy.mpr_reads, u_phy.writes, u_phy.code_changes, u_phy.min_settle_seen);
endtask

// Full training of every lane at the limits, against the cycle budget
task automatic train_full_run(output bit ok);
  longint took;
  bit seen;
  bit done;
  tlm_expect_job(JobFull);
  train_command(JobFull, TrainBudget, took, seen);
  ok = seen;
  if (!seen) return;
  $display("[tb] %s: full training took %0d cycles from the command write to the interrupt (target below %0d)",
           test_name, took, TrainBudget);
  check_job_end(JobFull, StateDone, 0);
  tlm_check("full training");
  check_wl_results(lane_mask_all);
  check_gate_results(lane_mask_all);
  check_read_results(lane_mask_all);
  read_job_done(JobFull, done);
  if (!done) return;
  check_write_results(lane_mask_all);
  check_trained_modes();
endtask

task automatic test_train_full();
  bit ok;
  train_bringup(1'b1);
  train_full_run(ok);
  if (!ok) return;
  check_train_common();
  check_held_modes(1'b1, 1'b1, 1'b1);
  wait_cycles(2000);
endtask

// Commands 1 to last_job one at a time, each against the reference model. With
// +CORNER, lane 0's eyes open at tap 0 and the last lane's at the last tap.
task automatic test_train_jobs(int unsigned last_job);
  longint took;
  bit seen;
  bit done;
  train_bringup(1'b1);
  tlm_expect_job(JobWl);
  train_command(JobWl, 400000, took, seen);
  if (!seen) return;
  $display("[tb] write leveling: %0d cycles", took);
  check_job_end(JobWl, StateDone, 0);
  tlm_check("write leveling");
  check_wl_results(lane_mask_all);

  tlm_expect_job(JobRg);
  train_command(JobRg, 400000, took, seen);
  if (!seen) return;
  $display("[tb] read gate: %0d cycles", took);
  check_job_end(JobRg, StateDone, 0);
  tlm_check("read gate");
  check_gate_results(lane_mask_all);

  tlm_expect_job(JobReadEye);
  train_command(JobReadEye, 1000000, took, seen);
  if (!seen) return;
  $display("[tb] read eye: %0d cycles", took);
  check_job_end(JobReadEye, StateDone, 0);
  tlm_check("read eye");
  check_read_results(lane_mask_all);

  if (last_job >= JobWriteEye) begin
    tlm_expect_job(JobWriteEye);
    train_command(JobWriteEye, 1000000, took, seen);
    if (!seen) return;
    $display("[tb] write eye: %0d cycles", took);
    check_job_end(JobWriteEye, StateDone, 0);
    tlm_check("write eye");
    read_job_done(JobWriteEye, done);
    if (!done) return;
    check_write_results(lane_mask_all);
  end
  check_trained_modes();
  check_train_common();
  check_held_modes(1'b1, 1'b1, last_job >= JobWriteEye);
  wait_cycles(2000);
endtask

// Tracking command: CTRL.TRACK_ENABLE, then command 6. The specification names no
// status for command 6, so an interrupt is awaited briefly and reported.
task automatic set_tracking(bit enable);
  logic [31:0] status;
  logic [31:0] causes;
  bit seen;
  u_apb.write(RegCtrl, enable ? 32'h2 : 32'h0);
  u_apb.write(RegCmd, JobTrack);
  wait_irq(4000, seen);
  u_apb.read(RegStatus, status);
  u_apb.read(RegIrqStatus, causes);
  $display("[tb] tracking %s: interrupt %0s, STATUS 0x%08h, IRQ_STATUS 0x%03h", enable ? "on" : "off",
           seen ? "seen" : "not seen", status, causes);
  if (seen && status[15:0] != 16'((StateDone << 8) | JobTrack)) begin
    tb_fail($sformatf("command 6 ended with STATUS[15:0] 0x%04h", status[15:0]));
  end
  if (causes & ((1 << IrqChecker) | (1 << IrqCaptureErr) | (1 << IrqDfiErr) | (1 << IrqJobFailed))) begin
    tb_fail($sformatf("IRQ_STATUS 0x%03h after command 6", causes));
  end
  clear_irq(causes);
endtask

// Codes against the truth after a tracking window
function automatic void print_track_state(int unsigned window);
  for (int l = 0; l < lane_count; l++) begin
    string text = "";
    for (int k = 0; k < LaneBits; k++) begin
      int b = l * LaneBits + k;
      text = {text, $sformatf(" %0d/%0d", rd_dq_dly[b], u_phy.true_rd_center(b))};
    end
    $display("[tb] window %0d cycle %0d lane %0d: gate %0d/%0d, read DQ%s", window, cycles, l, rd_gate_dly[l],
             u_phy.true_gate_center(l), text);
  end
endfunction

// Tracking under a read DQS drift of one tap per 40,000 cycles. Every lane drifts
// DRIFT_TURN taps one way and back, even lanes upward first and odd lanes downward
// first, and the write path does not drift. TRACK_INTERVAL and TRACK_HYSTERESIS keep
// their reset values unless +TRACK_INTERVAL is given. With +GRANT_HELD the controller
// grants every second tracking request only in the last cycle before its bound, and
// with +GRANT_SKIPPED it raises that grant in the cycle the request falls, so every
// second interval is skipped.
task automatic test_track_drift();
  bit ok;
  bit grant_skipped = $test$plusargs("GRANT_SKIPPED");
  bit grant_held = $test$plusargs("GRANT_HELD") || grant_skipped;
  bit holding = 1'b0;
  bit set_interval;
  logic [31:0] word;
  logic [31:0] skips;
  logic [31:0] longest;
  logic [31:0] interval;
  logic [31:0] hysteresis;
  logic [31:0] grant_bound;
  int unsigned turn = 8;
  int unsigned held_windows = 0;
  longint run_cycles = 960000;
  longint start;
  int unsigned seen_windows;
  int unsigned longest_read = 0;
  int worst_total = 0;
  int worst_at_window = 0;
  set_interval = $value$plusargs("TRACK_INTERVAL=%d", interval);
  void'($value$plusargs("DRIFT_TURN=%d", turn));
  void'($value$plusargs("DRIFT_CYCLES=%d", run_cycles));
  train_bringup(1'b1);
  u_phy.keep_clear_of_ends(int'(turn) + 2);
  train_full_run(ok);
  if (!ok) return;
  check_no_errors();

  // Firmware keeps the trained MR6 for recovery and reinitialization
  read_result(ResMr6, word);
  u_apb.write(RegParam0 + 16'(4 * 6), word);
  if (set_interval) u_apb.write(RegTrackInterval, interval);
  u_apb.read(RegTrackInterval, interval);
  u_apb.read(RegTrackHysteresis, hysteresis);
  u_apb.read(RegTrackGrantBound, grant_bound);
  u_mc.grant_bound[1] = grant_bound[15:0];
  u_apb.write(RegIrqEnable, IrqJobMask | (32'd1 << IrqChecker) | (32'd1 << IrqCaptureErr) | (32'd1 << IrqDfiErr));

  // Every second request is granted in its last cycle
  if (grant_held) begin
    holding = 1'b1;
    fork
      begin
        int unsigned counted = u_mc.requests[1];
        while (holding) begin
          wait_cycles(1);
          if (phymstr_req !== 1'b1 && u_mc.requests[1] != counted) begin
            counted = u_mc.requests[1];
            u_mc.ack_mode[1] = (counted % 2 == 0) ? u_mc.AckDelay :
                               grant_skipped ? u_mc.AckAtBound : u_mc.AckLastCycle;
            if (counted % 2 == 1) held_windows++;
          end
        end
      end
    join_none
  end

  u_phy.clear_worst();
  u_phy.monitor_enable = 1'b1;
  u_phy.drift_turn = turn;
  for (int l = 0; l < NumLanes; l++) u_phy.set_drift(l, DriftPeriod, (l % 2 == 0) ? 1 : -1);
  u_phy.start_drift();
  set_tracking(1'b1);
  $display("[tb] tracking: TRACK_INTERVAL %0d%s, TRACK_HYSTERESIS %0d, grant bound %0d, drift one tap per %0d cycles, %0d taps each way, for %0d cycles%s",
           interval[23:0], set_interval ? "" : " (reset value)", hysteresis[3:0], grant_bound[15:0], DriftPeriod, turn,
           run_cycles, grant_skipped ? ", every second interval skipped" :
                       grant_held ? ", every second grant held to the bound" : "");

  // Every tracking window: its length in the register and in the controller model
  start = cycles;
  seen_windows = u_mc.windows[1];
  while (cycles - start < run_cycles) begin
    wait_cycles(1);
    if (u_mc.windows[1] != seen_windows) begin
      logic [31:0] last;
      int unsigned measured = u_mc.win_len_last_kind[1];
      seen_windows = u_mc.windows[1];
      u_apb.read(RegWinLenLast, last);
      if (last[15:0] > longest_read) longest_read = last[15:0];
      if (u_phy.deviation_now() > worst_at_window) worst_at_window = u_phy.deviation_now();
      if (tap_distance(int'(last[15:0]), int'(measured)) > 1) begin
        tb_fail($sformatf("WIN_LEN_LAST %0d, controller measured %0d", last[15:0], measured));
      end
      if (last[15:0] >= TrackWindowLimit || measured >= TrackWindowLimit) begin
        tb_fail($sformatf("tracking window %0d lasted %0d cycles (WIN_LEN_LAST %0d), limit %0d", seen_windows,
                          measured, last[15:0], TrackWindowLimit));
      end
      if ($test$plusargs("TRACK_VERBOSE")) print_track_state(seen_windows);
      if (seen_windows % 4 == 0) begin
        $display("[tb] cycle %0d: %0d tracking windows, drift %0d taps on lane 0 and %0d on lane 1, worst so far %0d/%0d/%0d/%0d",
                 cycles, seen_windows, u_phy.drift_now(0), u_phy.drift_now(1), u_phy.worst[0], u_phy.worst[1],
                 u_phy.worst[2], u_phy.worst[3]);
      end
    end
  end
  holding = 1'b0;
  set_tracking(1'b0);
  u_phy.monitor_enable = 1'b0;

  for (int k = 0; k < 4; k++) begin
    $display("[tb] worst deviation %s", u_phy.worst_text(k));
    if (u_phy.worst[k] > worst_total) worst_total = u_phy.worst[k];
    if (u_phy.worst[k] > TrackTolerance) begin
      tb_fail($sformatf("trained center off the truth by more than %0d taps: %s", TrackTolerance, u_phy.worst_text(k)));
    end
  end
  u_apb.read(RegTrackSkipCount, skips);
  u_apb.read(RegWinLenMax, longest);
  $display("[tb] %s: worst deviation %0d taps (%0d sampled after each window), longest tracking window %0d cycles (controller) %0d (WIN_LEN_LAST), %0d windows, %0d held to the bound, %0d skipped, WIN_LEN_MAX %0d",
           test_name, worst_total, worst_at_window, u_mc.win_len_max_kind[1], longest_read, u_mc.windows[1],
           held_windows, skips[15:0], longest[15:0]);
  if (u_mc.windows[1] < run_cycles / interval[23:0] / (grant_skipped ? 2 : 1) - 2) begin
    tb_fail($sformatf("%0d tracking windows in %0d cycles at an interval of %0d", u_mc.windows[1], run_cycles,
                      interval[23:0]));
  end
  if (u_mc.win_len_max_kind[1] >= TrackWindowLimit) begin
    tb_fail($sformatf("longest tracking window %0d cycles, limit %0d", u_mc.win_len_max_kind[1], TrackWindowLimit));
  end
  if (skips[15:0] != 16'(u_mc.withdrawn[1])) begin
    tb_fail($sformatf("TRACK_SKIP_COUNT %0d, controller saw %0d withdrawn tracking requests", skips[15:0], u_mc.withdrawn[1]));
  end
  if (!grant_skipped && u_mc.withdrawn[1] != 0) begin
    tb_fail($sformatf("%0d tracking requests withdrawn", u_mc.withdrawn[1]));
  end
  if (grant_skipped && u_mc.withdrawn[1] + 2 < held_windows) begin
    tb_fail($sformatf("%0d tracking requests withdrawn, %0d set up to be skipped", u_mc.withdrawn[1], held_windows));
  end
  if (grant_held && held_windows == 0) tb_fail("no tracking grant was held to the bound");
  check_trained_modes();
  check_train_common();
endtask

// Counters are read between requests, so that none is still open
task automatic wait_no_request();
  while (phymstr_req === 1'b1 || phyupd_req === 1'b1) wait_cycles(1);
  wait_cycles(2);
endtask

// The controller withholds every tracking grant, or raises it in the very cycle the
// request falls. Each interval is skipped and counted, no code changes and the
// controller's own refresh goes on. Then grants resume.
task automatic test_track_grant(string variant);
  logic [31:0] skips;
  logic [31:0] causes;
  int unsigned interval = 4000;
  int unsigned grant_bound = 64;
  int unsigned code_changes;
  int unsigned port_changes;
  int unsigned block_commands;
  int unsigned refreshes;
  longint run_cycles = 40000;
  bringup(1'b1);
  program_timing(default_timing());
  u_mc.ack_mode[1] = (variant == "withhold") ? u_mc.AckWithhold : u_mc.AckAtBound;
  u_mc.grant_bound[1] = grant_bound;
  u_apb.write(RegTrackInterval, interval);
  u_apb.write(RegTrackGrantBound, grant_bound);
  u_apb.write(RegIrqEnable, IrqJobMask | (32'd1 << IrqChecker) | (32'd1 << IrqCaptureErr) | (32'd1 << IrqDfiErr));
  code_changes = u_phy.code_changes;
  port_changes = dut.u_tb_checks.code_changes;
  block_commands = u_mc.block_commands;
  refreshes = u_phy.u_rank.refreshes;
  set_tracking(1'b1);
  wait_cycles(int'(run_cycles));
  wait_no_request();

  u_apb.read(RegTrackSkipCount, skips);
  u_apb.read(RegIrqStatus, causes);
  $display("[tb] %s: %0d tracking requests, %0d withdrawn, %0d windows, TRACK_SKIP_COUNT %0d, IRQ_STATUS 0x%03h",
           test_name, u_mc.requests[1], u_mc.withdrawn[1], u_mc.windows[1], skips[15:0], causes);
  $display("[tb] %s: %0d refreshes by the controller in %0d cycles, longest gap %0d cycles, tREFI %0d", test_name,
           u_phy.u_rank.refreshes - refreshes, run_cycles, u_phy.u_rank.max_ref_gap, timing.t_refi);
  if (u_mc.requests[1] < run_cycles / interval - 1) begin
    tb_fail($sformatf("%0d tracking requests in %0d cycles at an interval of %0d", u_mc.requests[1], run_cycles, interval));
  end
  if (u_mc.windows[1] != 0) tb_fail($sformatf("%0d tracking windows without a grant", u_mc.windows[1]));
  if (u_mc.withdrawn[1] != u_mc.requests[1]) begin
    tb_fail($sformatf("%0d of %0d tracking requests withdrawn", u_mc.withdrawn[1], u_mc.requests[1]));
  end
  if (skips[15:0] != 16'(u_mc.withdrawn[1])) begin
    tb_fail($sformatf("TRACK_SKIP_COUNT %0d, %0d requests withdrawn at the bound", skips[15:0], u_mc.withdrawn[1]));
  end
  if (!causes[IrqTrackSkip]) tb_fail("TRACK_SKIP not raised");
  if (u_phy.code_changes != code_changes || dut.u_tb_checks.code_changes != port_changes) begin
    tb_fail("PHY codes changed although no tracking window was granted");
  end
  if (u_mc.block_commands != block_commands) tb_fail("the block drove commands without a grant");
  if (u_phy.u_rank.max_ref_gap > 2 * timing.t_refi) begin
    tb_fail($sformatf("controller refresh gap of %0d cycles, tREFI %0d", u_phy.u_rank.max_ref_gap, timing.t_refi));
  end
  check_no_errors();
  clear_irq(causes);

  // Grants resume: the next interval gets its window and nothing more is skipped
  wait_no_request();
  u_mc.ack_mode[1] = u_mc.AckDelay;
  u_mc.ack_delay[1] = 4;
  wait_cycles(2 * interval);
  wait_no_request();
  u_apb.read(RegTrackSkipCount, causes);
  $display("[tb] %s: after grants resume, %0d tracking windows, longest %0d cycles, TRACK_SKIP_COUNT %0d", test_name,
           u_mc.windows[1], u_mc.win_len_max_kind[1], causes[15:0]);
  if (u_mc.windows[1] == 0) tb_fail("no tracking window after grants resumed");
  if (causes[15:0] != skips[15:0]) tb_fail("TRACK_SKIP_COUNT moved while grants were given");
  set_tracking(1'b0);
  check_no_errors();
  check_train_windows();
endtask

// A sweep that outlasts eight refresh intervals under the hold, with the refresh-owed
// event above eight: the ninth owed refresh is a REFRESH error. With RETRY_LIMIT 0 the job ends failed (reason 4) after the
// recovery has left MPR mode, paid the owed refreshes and released the window.
task automatic test_refresh_hold_overrun();
  ddr_timing_t t;
  logic [31:0] data;
  longint took;
  bit seen;
  int unsigned block_refreshes;
  train_bringup(1'b1);
  t = default_timing();
  t.t_refi = 200;
  program_timing(t);
  u_apb.write(RegRetryLimit, 0);
  // An owed-refresh limit above eight keeps the routine in MPR mode until the ninth
  u_apb.write(RegRefOwedLimit, 15);
  // The overrun is the case under test, so the rank reports its gap instead of failing
  u_phy.u_rank.check_refresh_interval = 1'b0;
  u_phy.u_rank.verbose = $test$plusargs("RANK_VERBOSE");
  // The restore after the error may land while MPR reads wait for their captures
  u_phy.restore_allowance = 1;
  block_refreshes = u_phy.u_rank.block_refreshes;
  train_command(JobRg, 200000, took, seen);
  if (!seen) return;
  $display("[tb] %s: job ended %0d cycles after the command", test_name, took);
  check_job_end(JobRg, StateFailed, WhyRetry);
  for (int c = 0; c < err_class_count; c++) begin
    u_apb.read(RegErrCount0 + 16'(4 * c), data);
    if (c == ErrRefreshClass && data != 1) tb_fail($sformatf("ERR_COUNT[REFRESH] = %0d, expected 1", data));
    if (c != ErrRefreshClass && data != 0) tb_fail($sformatf("ERR_COUNT[%0d] = %0d", c, data));
  end
  u_apb.read(RegErrFirst, data);
  $display("[tb] %s: ERR_FIRST 0x%08h", test_name, data);
  if (!data[31] || data[3:0] != 4'(ErrRefreshClass)) tb_fail($sformatf("ERR_FIRST 0x%08h, expected class REFRESH", data));
  check_dram_modes();
  $display("[tb] %s: %0d refreshes by the block, longest gap while it owned the bus %0d cycles (9 tREFI = %0d), REF in MPR mode %0d",
           test_name, u_phy.u_rank.block_refreshes - block_refreshes, u_phy.u_rank.max_ref_gap_owned, 9 * t.t_refi,
           u_phy.u_rank.ref_in_mpr);
  u_phy.restore_allowance = 0;
  if (u_phy.u_rank.block_refreshes - block_refreshes < 9) begin
    tb_fail($sformatf("%0d refreshes by the block, expected the one at the grant and eight owed ones",
                      u_phy.u_rank.block_refreshes - block_refreshes));
  end
  check_train_windows();

  // A normal tREFI afterwards: the same job completes
  program_timing(default_timing());
  u_apb.write(RegRetryLimit, 3);
  u_apb.write(RegRefOwedLimit, 6);
  u_phy.u_rank.check_refresh_interval = 1'b1;
  train_command(JobRg, 400000, took, seen);
  if (!seen) return;
  check_job_end(JobRg, StateDone, 0);
  check_gate_results(lane_mask_all);
  check_dram_modes();
endtask

// Command 7 in an update window: enabled lanes take the firmware's codes, the rest
// and every per-bit code stay, and codes change only while the window is granted
bit          update_watch = 1'b0;
int unsigned update_changes_inside = 0;
int unsigned update_changes_outside = 0;
logic [3*MaxLanes*DelayW-1:0] update_codes_q = '0;
logic        update_granted_q = 1'b0;

always @(posedge clk) begin
  logic [3*MaxLanes*DelayW-1:0] lane_codes;
  lane_codes = '0;
  lane_codes[NumLanes*DelayW-1:0] = wr_dqs_dly;
  lane_codes[MaxLanes*DelayW+:NumLanes*DelayW] = rd_gate_dly;
  lane_codes[2*MaxLanes*DelayW+:NumLanes*DelayW] = rd_vref;
  if (update_watch && lane_codes != update_codes_q) begin
    if (update_granted_q) update_changes_inside++;
    else update_changes_outside++;
  end
  update_codes_q = lane_codes;
  update_granted_q = u_mc.upd_granted_o;
end

task automatic apply_round(int unsigned round, ref logic [5:0] expect_dqs[MaxLanes], ref logic [5:0] expect_gate[MaxLanes],
                           ref logic [5:0] expect_vref[MaxLanes]);
  int unsigned mask;
  longint took;
  bit seen;
  code_t [NumBits-1:0] rd_dq_before;
  code_t [NumBits-1:0] wr_dq_before;
  logic [31:0] reg_value;
  mask = $urandom_range(1, (1 << MaxLanes) - 1);
  for (int l = 0; l < max_lane_count; l++) begin
    logic [5:0] dqs = 6'($urandom);
    logic [5:0] gate = 6'($urandom);
    logic [5:0] vref_code = 6'($urandom);
    u_apb.write(RegParam0 + 16'(4 * (ParamApply0 + l)), (32'(mask[l]) << 31) | (32'(vref_code) << 16) |
                (32'(gate) << 8) | 32'(dqs));
    if (mask[l] && l < NumLanes) begin
      expect_dqs[l] = dqs;
      expect_gate[l] = gate;
      expect_vref[l] = vref_code;
    end
  end
  rd_dq_before = rd_dq_dly;
  wr_dq_before = wr_dq_dly;
  update_watch = 1'b1;
  train_command(JobApply, 40000, took, seen);
  if (!seen) return;
  $display("[tb] %s round %0d: lane mask 0x%02h, job ended after %0d cycles", test_name, round, mask, took);
  check_job_end(JobApply, StateDone, 0);
  update_watch = 1'b0;
  for (int l = 0; l < lane_count; l++) begin
    $display("[tb] lane %0d: WR_DQS %0d RD_GATE %0d RD_VREF %0d, expected %0d %0d %0d", l, wr_dqs_dly[l],
             rd_gate_dly[l], rd_vref[l], expect_dqs[l], expect_gate[l], expect_vref[l]);
    if (wr_dqs_dly[l] != expect_dqs[l] || rd_gate_dly[l] != expect_gate[l] || rd_vref[l] != expect_vref[l]) begin
      tb_fail($sformatf("lane %0d: codes %0d/%0d/%0d, expected %0d/%0d/%0d", l, wr_dqs_dly[l], rd_gate_dly[l], rd_vref[l],
                        expect_dqs[l], expect_gate[l], expect_vref[l]));
    end
    u_apb.read(RegWrDqs0 + 16'(4 * l), reg_value);
    if (reg_value[5:0] != expect_dqs[l]) tb_fail($sformatf("lane %0d: WR_DQS register %0d", l, reg_value[5:0]));
    u_apb.read(RegRdGate0 + 16'(4 * l), reg_value);
    if (reg_value[5:0] != expect_gate[l]) tb_fail($sformatf("lane %0d: RD_GATE register %0d", l, reg_value[5:0]));
    u_apb.read(RegRdVref0 + 16'(4 * l), reg_value);
    if (reg_value[5:0] != expect_vref[l]) tb_fail($sformatf("lane %0d: RD_VREF register %0d", l, reg_value[5:0]));
  end
  if (rd_dq_dly != rd_dq_before || wr_dq_dly != wr_dq_before) tb_fail("command 7 changed a per-bit code");
endtask

task automatic test_update_apply();
  logic [5:0] expect_dqs[MaxLanes];
  logic [5:0] expect_gate[MaxLanes];
  logic [5:0] expect_vref[MaxLanes];
  bringup(1'b1);
  program_timing(default_timing());
  foreach (expect_dqs[l]) begin
    expect_dqs[l] = 0;
    expect_gate[l] = 0;
    expect_vref[l] = 0;
  end
  for (int round = 0; round < apply_rounds; round++) apply_round(round, expect_dqs, expect_gate, expect_vref);
  $display("[tb] %s: %0d update windows, longest %0d cycles, lane code changes %0d inside and %0d outside them",
           test_name, u_mc.windows[2], u_mc.win_len_max_kind[2], update_changes_inside, update_changes_outside);
  if (u_mc.windows[2] != apply_rounds) tb_fail($sformatf("%0d update windows for %0d commands", u_mc.windows[2], apply_rounds));
  if (u_mc.windows[0] != 0 || u_mc.windows[1] != 0) tb_fail("command 7 took a PHY-master window");
  if (update_changes_outside != 0) tb_fail("lane codes changed outside the update window");
  if (update_changes_inside == 0) tb_fail("no lane code changed inside the update windows");
  check_no_errors();
  check_train_windows();
endtask
