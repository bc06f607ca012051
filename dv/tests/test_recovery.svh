// Error recovery, fallback from patched code, restore of the settings and the
// release of the window

localparam int unsigned ReadEyeJob = 3;
localparam int unsigned ParamReadVref = 11;

// Counts of every error class against the expected ones
task automatic check_err_counts(int unsigned expected[NumErrClasses], string what);
  logic [31:0] data;
  for (int c = 1; c < NumErrClasses; c++) begin
    u_apb.read(RegErrCount0 + 16'(4 * c), data);
    if (data[15:0] != 16'(expected[c])) tb_fail($sformatf("%s: ERR_COUNT[%0d] = %0d, expected %0d", what, c, data[15:0], expected[c]));
  end
endtask

task automatic wait_job_causes(longint bound, string what, output logic [31:0] causes, output bit seen);
  wait_irq_bits((32'd1 << IrqJobDone) | (32'd1 << IrqJobFailed), bound, causes, seen);
  if (!seen) tb_fail($sformatf("%s: no job end within %0d cycles", what, bound));
endtask

// Fallback after a control-flow error in patched code, and the ROM-only retry.
// error_class is the class the broken patch must raise.
task automatic expect_fallback_retry(int unsigned error_class, string what);
  logic [31:0] causes;
  logic [31:0] status;
  logic [31:0] first;
  logic [31:0] marker;
  int unsigned expected[NumErrClasses];
  int unsigned overlay_pcs;
  int unsigned windows_before = u_mc.windows[0];
  bit seen;
  u_apb.write(RegIrqEnable, IrqErrorMask);
  u_apb.write(RegCmd, JobWl);
  wait_job_causes(800000, what, causes, seen);
  if (!seen) return;
  finish_job(JobWl, StateDone, 0, (32'd1 << IrqChecker) | (32'd1 << IrqPatchFallback), what, causes);
  if (!causes[IrqChecker]) tb_fail($sformatf("%s: no CHECKER interrupt", what));
  if (!causes[IrqPatchFallback]) tb_fail($sformatf("%s: no PATCH_FALLBACK interrupt", what));
  foreach (expected[c]) expected[c] = 0;
  expected[error_class] = 1;
  check_err_counts(expected, what);
  u_apb.read(RegErrFirst, first);
  $display("[tb] %s: ERR_FIRST class %0d PC 0x%03h logged %0d", what, first[3:0], first[27:16], first[31]);
  if (!first[31] || first[3:0] != error_class) tb_fail($sformatf("%s: ERR_FIRST 0x%08h, expected class %0d", what, first, error_class));
  read_patch_status(status);
  if (status[3:0] != PatchStateFallback || !status[10] || status[9]) begin
    tb_fail($sformatf("%s: PATCH_STATUS 0x%03h, expected fallback with redirects off", what, status));
  end
  if (u_mc.windows[0] - windows_before != 2) begin
    tb_fail($sformatf("%s: %0d training windows, expected the failed one and the retry", what,
                      u_mc.windows[0] - windows_before));
  end
  check_wl_results(lane_mask_all);
  check_dram_modes();

  // Redirects stay off: the next job runs from the ROM alone
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
  clean_wl_job({what, ", next job"}, marker, overlay_pcs, 1'b0);
  if (overlay_pcs != 0) tb_fail($sformatf("%s: PC seen in the overlay after the fallback", what));
  check_err_counts(expected, {what, ", next job"});
  wait_cycles(500);
endtask

// Corner case: a mid-block redirect whose entry names the wrong block offset
// or the wrong source signature
task automatic test_patch_mid_bad(string variant);
  phex_t image;
  bit ok;
  int entry = -1;
  bringup(1'b1);
  load_patch("wl_patch_mid", 1, image, ok);
  if (!ok) return;
  for (int i = 0; i < CamEntries; i++) begin
    if (image[PhexCamBase+2*i][0] && image[PhexCamBase+2*i+1][7:0] != 0 && entry < 0) entry = i;
  end
  if (entry < 0) begin
    tb_fail("wl_patch_mid has no mid-block entry");
    return;
  end
  if (variant == "offset") image[PhexCamBase+2*entry+1][7:0] += 8'd1;
  else image[PhexCamBase+2*entry+1][23:8] ^= 16'h0001;
  image[3] = phex_crc(image);
  install_patch(image, {"wl_patch_mid with a wrong ", variant});
  expect_fallback_retry(ErrBlockLen, {"wrong ", variant});
endtask

// Finding 8: an overlay block that returns to the ROM with a wrong adjusting word
task automatic test_patch_bad_exit();
  phex_t image;
  bit ok;
  int siga = -1;
  bringup(1'b1);
  load_patch("wl_patch_whole", 1, image, ok);
  if (!ok) return;
  for (int k = 0; k < int'(image[2]); k++) begin
    if (image[PhexImageBase+k][30:26] == 5'(OpSigA)) siga = k;
  end
  if (siga < 0) begin
    tb_fail("wl_patch_whole has no SIGA word");
    return;
  end
  // Two bits of A flip, so the parity still holds
  image[PhexImageBase+siga] ^= 32'h0000_0003;
  image[3] = phex_crc(image);
  install_patch(image, "wl_patch_whole with a wrong A");
  expect_fallback_retry(ErrSignature, "wrong exit adjustment");
endtask

// Finding 4: every result is in the RAM in the first cycle JOB_DONE is visible
task automatic read_results_now(output logic [31:0] words[MaxLanes]);
  u_apb.allow_unknown = 1'b1;
  for (int l = NumLanes - 1; l >= 0; l--) read_result(ResWl + l, words[l]);
  u_apb.allow_unknown = 1'b0;
endtask

task automatic test_results_at_irq();
  logic [31:0] early[MaxLanes];
  logic [31:0] late[MaxLanes];
  logic [31:0] first_job[MaxLanes];
  logic [31:0] status;
  logic [31:0] ucode_irq;
  bit seen;
  longint rise;
  bringup(1'b1);
  for (int job = 0; job < 2; job++) begin
    if (job == 1) begin
      // New truth, so a result that has not drained still holds the first job's tap
      for (int l = 0; l < NumLanes; l++) u_phy.wl_tap[l] = 8 + (u_phy.wl_tap[l] - 8 + 17 + 5 * l) % 48;
    end
    u_apb.write(RegCmd, JobWl);
    wait_irq(400000, seen);
    rise = cycles;
    if (!seen) begin
      tb_fail($sformatf("job %0d: no interrupt", job));
      return;
    end
    u_apb.read(RegUcodeIrq, ucode_irq);
    u_apb.read(RegStatus, status);
    read_results_now(early);
    $display("[tb] job %0d: results read %0d to %0d cycles after the interrupt rose", job, 2, cycles - rise);
    if (ucode_irq != 1 || status[15:0] != 16'(0 | (StateDone << 8) | JobWl)) begin
      tb_fail($sformatf("job %0d: UCODE_IRQ 0x%0h STATUS 0x%08h at the interrupt", job, ucode_irq, status));
    end
    check_job_end(JobWl, StateDone, 0);
    wait_cycles(200);
    read_results_now(late);
    for (int l = 0; l < NumLanes; l++) begin
      if (early[l] !== late[l]) tb_fail($sformatf("job %0d lane %0d: 0x%08h at the interrupt, final 0x%08h", job, l, early[l], late[l]));
      if (job == 1 && early[l] === first_job[l]) tb_fail($sformatf("lane %0d: the first job's result is still in the RAM", l));
      first_job[l] = late[l];
    end
    check_wl_results(lane_mask_all);
  end
  check_no_errors();
  wait_cycles(500);
endtask

// Finding 4: a release and a wait in one block end the window and drain the
// buffer without another event
task automatic test_release_then_wait();
  phex_t image;
  bit ok;
  bit seen;
  logic [31:0] status;
  logic [31:0] word;
  int unsigned overlay_pcs;
  longint start;
  bringup(1'b1);
  load_patch("rel_wait", 1, image, ok);
  if (!ok) return;
  install_patch(image, "rel_wait");
  for (int job = 0; job < 2; job++) begin
    run_job(JobWl, 400000, 1'b0, overlay_pcs, seen);
    if (!seen) return;
    start = cycles;
    do u_apb.read(RegStatus, status); while (status[StatusWinHeld] && cycles - start < 4000);
    $display("[tb] job %0d: window ended %0d cycles after the interrupt, STATUS 0x%08h", job, cycles - start, status);
    if (status[StatusWinHeld] || phymstr_req) tb_fail($sformatf("job %0d: window still held", job));
    if (status[31:20] < 12'h800) tb_fail($sformatf("job %0d: PC 0x%03h, expected the overlay wait", job, status[31:20]));
    read_result(ResProgress, word);
    if (word != 0) tb_fail($sformatf("job %0d: progress record 0x%08h, not drained", job, word));
    check_job_end(JobWl, StateDone, 0);
    check_wl_results(lane_mask_all);
  end
  check_no_errors();
  check_windows();
  wait_cycles(500);
endtask

// Finding 7: a capture fault on every tracking window until ERR_LIMIT
task automatic start_tracking(int unsigned interval);
  u_mc.ack_delay[1] = 4;
  u_mc.grant_bound[1] = 1000;
  u_apb.write(RegTrackGrantBound, 1000);
  u_apb.write(RegTrackInterval, interval);
  u_apb.write(RegCtrl, 32'h2);
  enable_tracking_job();
endtask

task automatic test_track_err_limit();
  logic [31:0] causes;
  logic [31:0] status;
  logic [31:0] data;
  int unsigned capture_errors = 0;
  int unsigned requests;
  int unsigned mc_commands;
  int unsigned expected[NumErrClasses];
  bit fatal = 1'b0;
  longint start;
  bringup(1'b1);
  u_apb.write(RegIrqEnable, IrqErrorMask);
  start_tracking(3000);
  u_phy.drop_captures = 32'h7FFF_FFFF;
  start = cycles;
  while (!fatal && cycles - start < 100000) begin
    u_apb.read(RegIrqStatus, causes);
    if (causes[IrqCaptureErr]) capture_errors++;
    if (causes[IrqFatal]) begin
      fatal = 1'b1;
      u_apb.read(RegStatus, status);
      $display("[tb] FATAL after %0d cycles: STATUS 0x%08h, request %0b, owned %0b", cycles - start, status,
               phymstr_req, u_mc.block_owns_o);
      if (phymstr_req || u_mc.block_owns_o || status[StatusWinHeld]) tb_fail("halted while the window is held");
      if (!status[StatusHalted]) tb_fail("FATAL without STATUS.HALTED");
      if (status[15:0] != 16'((WhyHalted << 12) | (StateFailed << 8))) tb_fail($sformatf("STATUS[15:0] 0x%04h at the halt", status[15:0]));
    end
    if (causes & ~(32'd1 << IrqFatal)) clear_irq(causes & ~(32'd1 << IrqFatal));
    wait_cycles(8);
  end
  if (!fatal) begin
    tb_fail("no halt within 100000 cycles");
    return;
  end
  u_apb.read(RegErrLimit, data);
  foreach (expected[c]) expected[c] = 0;
  expected[ErrCapture] = data[7:0];
  check_err_counts(expected, "at the halt");
  $display("[tb] %0d tracking windows, %0d capture-error interrupts seen, %0d MPR reads", u_mc.windows[1],
           capture_errors, u_phy.mpr_reads);
  if (u_mc.windows[1] != data[7:0]) tb_fail($sformatf("%0d tracking windows, expected %0d", u_mc.windows[1], data[7:0]));
  check_dram_modes();
  if (u_phy.u_rank.mr[3] != mr_values[3] || u_phy.u_rank.mr[1] != mr_values[1]) tb_fail("mode registers not restored");

  // The halted block leaves the bus to the controller
  requests = u_mc.requests[0] + u_mc.requests[1] + u_mc.requests[2];
  mc_commands = u_mc.mc_commands;
  wait_cycles(20000);
  if (u_mc.requests[0] + u_mc.requests[1] + u_mc.requests[2] != requests) tb_fail("window request after the halt");
  if (u_mc.mc_commands == mc_commands) tb_fail("no controller traffic after the halt");
  u_phy.drop_captures = 0;
endtask

// R1: an abort in the middle of the read-eye Vref sweep puts back the
// pre-job codes, not the trial ones
task automatic train_wl_rg();
  int unsigned overlay_pcs;
  bit seen;
  run_job(JobWl, 400000, 1'b0, overlay_pcs, seen);
  if (seen) check_job_end(JobWl, StateDone, 0);
  run_job(JobRg, 400000, 1'b0, overlay_pcs, seen);
  if (seen) check_job_end(JobRg, StateDone, 0);
endtask

task automatic test_abort_restore();
  phy_codes_t pre_job;
  logic [31:0] causes;
  logic [31:0] data;
  int unsigned expected[NumErrClasses];
  bit trial_seen = 1'b0;
  bit seen;
  longint start;
  longint trial_at = 0;
  bringup(1'b1);
  train_wl_rg();
  pre_job = current_codes();
  u_apb.write(RegIrqEnable, IrqErrorMask);
  u_apb.write(RegParam0 + 16'(4 * ParamReadVref), 0);
  u_apb.write(RegCmd, ReadEyeJob);
  start = cycles;
  while (cycles - start < 200000) begin
    wait_cycles(1);
    if (!trial_seen && u_mc.block_owns_o && rd_vref != pre_job[NumLanes*DelayW-1:0]) begin
      trial_seen = 1'b1;
      trial_at = cycles;
    end
    if (trial_seen && cycles - trial_at >= 6000) break;
  end
  if (!trial_seen) tb_fail("no trial read Vref seen during the read eye");
  $display("[tb] abort %0d cycles into the job, trial Vref seen for %0d cycles, %0d codes differ", cycles - start,
           cycles - trial_at, codes_count_diff(current_codes(), pre_job));
  // The restore after the abort may land while reads wait for their captures
  u_phy.restore_allowance = 1;
  u_apb.write(RegCtrl, 32'h1);
  wait_job_causes(40000, "aborted read eye", causes, seen);
  u_phy.restore_allowance = 0;
  if (!seen) return;
  finish_job(ReadEyeJob, StateFailed, WhyAbort, '0, "aborted read eye", causes);
  if (current_codes() != pre_job) tb_fail($sformatf("codes after the abort: %s", codes_diff(current_codes(), pre_job)));
  for (int l = 0; l < NumLanes; l++) begin
    u_apb.read(RegRdVref0 + 16'(4 * l), data);
    if (data[5:0] != pre_job[l*DelayW+:DelayW]) tb_fail($sformatf("RD_VREF[%0d] %0d after the abort", l, data[5:0]));
  end
  foreach (expected[c]) expected[c] = 0;
  expected[ErrAbort] = 1;
  check_err_counts(expected, "after the abort");
  check_dram_modes();
  check_windows();
  wait_cycles(5000);
  if (current_codes() != pre_job) tb_fail($sformatf("codes 5000 cycles after the abort: %s", codes_diff(current_codes(), pre_job)));
endtask

// R2: the release waits behind an MRS and the owed refreshes
longint order_grant = -1;
longint order_fall = -1;
longint order_refs[$];
longint order_mrs[$];
int unsigned order_mrs_reg[$];
bit order_monitor = 1'b0;

always @(posedge clk) begin
  if (order_monitor) begin
    if (u_mc.block_owns_o && order_grant < 0) order_grant = cycles;
    if (u_mc.block_owns_o) begin
      for (int p = 0; p < NumPhases; p++) begin
        ddr_op_t op;
        op = decode(phy_cmd[p]);
        if (op.cmd == CmdRef) order_refs.push_back(cycles);
        if (op.cmd == CmdMrs) begin
          order_mrs.push_back(cycles);
          order_mrs_reg.push_back(op.mr);
        end
      end
    end
    if (order_grant >= 0 && order_fall < 0 && phymstr_req !== 1'b1) order_fall = cycles;
  end
end

task automatic test_release_order();
  phex_t image;
  ddr_timing_t t;
  bit ok;
  bit seen;
  int unsigned overlay_pcs;
  int unsigned due;
  int unsigned after_exit = 0;
  longint last_mrs;
  bringup(1'b1);
  t = timing;
  t.t_refi = 1500;
  program_timing(t);
  u_apb.write(RegRefOwedLimit, 8);
  load_patch("rel_mrs", 1, image, ok);
  if (!ok) return;
  install_patch(image, "rel_mrs");
  order_monitor = 1'b1;
  run_job(JobWl, 400000, 1'b0, overlay_pcs, seen);
  if (!seen) return;
  check_job_end(JobWl, StateDone, 0);
  check_wl_run(lane_mask_all);
  order_monitor = 1'b0;
  if (order_mrs.size() < 3 || order_fall < 0) begin
    tb_fail($sformatf("%0d MRS and window end %0d", order_mrs.size(), order_fall));
    return;
  end
  last_mrs = order_mrs[$];
  if (order_mrs_reg[$] != 6) tb_fail($sformatf("last MRS of the window is MR%0d, expected MR6", order_mrs_reg[$]));
  foreach (order_refs[i]) if (order_refs[i] > order_mrs[order_mrs.size()-2]) after_exit++;
  due = 1 + int'((last_mrs - order_grant - 2 * timing.t_rfc) / timing.t_refi);
  $display("[tb] window %0d to %0d: %0d REF (%0d after leaving leveling mode, %0d due before the last MRS), last REF %0d, last MRS %0d",
           order_grant, order_fall, order_refs.size(), after_exit, due, order_refs[$], last_mrs);
  if (order_refs.size() < due) tb_fail($sformatf("%0d refreshes in the window, %0d were due", order_refs.size(), due));
  if (after_exit == 0) tb_fail("no owed refresh paid after leaving leveling mode");
  if (order_fall - last_mrs < timing.t_mod) tb_fail($sformatf("window ended %0d cycles after the MRS, tMOD %0d", order_fall - last_mrs, timing.t_mod));
  if (order_fall - order_refs[$] < timing.t_rfc) tb_fail($sformatf("window ended %0d cycles after a REF, tRFC %0d", order_fall - order_refs[$], timing.t_rfc));
  if (u_mc.releases_checked == 0) tb_fail("the controller checked no command after the release");
  wait_cycles(1000);
endtask

// R3: sixteen result writes and a status write in one patched block
task automatic test_wb_overflow();
  phex_t image;
  bit ok;
  bit seen;
  int slot = -1;
  insn_stat_t stat;
  logic [31:0] causes;
  logic [31:0] status;
  logic [31:0] data;
  bringup(1'b1);
  load_patch("wb_overflow", 1, image, ok);
  if (!ok) return;
  for (int k = 0; k < int'(image[2]); k++) begin
    if (image[PhexImageBase+k][30:26] == 5'(OpLi) && image[PhexImageBase+k][15:0] == 16'h1717) slot = k;
  end
  if (slot < 0) begin
    tb_fail("wb_overflow has no marked slot");
    return;
  end
  stat = '0;
  stat.opcode = OpStat;
  stat.kind = StatStatus;
  stat.imm = 16'((StateRunning << 8) | JobWl);
  image[PhexImageBase+slot] = with_parity(32'(stat));
  image[3] = phex_crc(image);
  install_patch(image, "wb_overflow");
  u_apb.write(RegIrqEnable, IrqErrorMask);
  u_apb.write(RegCmd, JobWl);
  wait_job_causes(800000, "write-buffer overflow", causes, seen);
  if (!seen) return;
  u_apb.read(RegStatus, status);
  finish_job(JobWl, status[11:8] == StateDone ? StateDone : StateFailed, status[15:12], IrqErrorMask & ~(32'd1 << IrqFatal),
             "write-buffer overflow", causes);
  u_apb.read(RegErrCount0 + 16'(4 * ErrWindow), data);
  if (data[15:0] == 0) tb_fail("no WINDOW error for the seventeenth write-buffer entry");
  if (!causes[IrqChecker]) tb_fail("no CHECKER interrupt for the overflow");
  for (int c = 1; c < NumErrClasses; c++) begin
    u_apb.read(RegErrCount0 + 16'(4 * c), data);
    if (data != 0) $display("[tb] ERR_COUNT[%0d] = %0d", c, data);
  end
  if (status[11:8] == StateDone) check_wl_results(lane_mask_all);
  check_dram_modes();
  wait_cycles(500);
endtask

// R4: a block reset inside a tracking window
task automatic reprogram_after_block_reset();
  program_timing(timing);
  u_apb.write(RegSettle, settle);
  u_apb.write(RegCmdPhase, cmd_phase);
  u_apb.write(RegCaptureTimeout, 32);
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
  program_params(lane_mask_all, wl_bursts, 0, NumTaps - 1);
endtask

task automatic abort_idle_probe(phy_codes_t expected, string what);
  logic [31:0] causes;
  bit seen;
  u_apb.write(RegCtrl, 32'h1);
  wait_job_causes(20000, what, causes, seen);
  if (!seen) return;
  finish_job(0, StateFailed, WhyAbort, '0, what, causes);
  if (current_codes() != expected) tb_fail($sformatf("%s: %s", what, codes_diff(current_codes(), expected)));
endtask

task automatic test_reset_in_track();
  phy_codes_t trained;
  phy_codes_t committed;
  bit probe_seen = 1'b0;
  bit bus_back = 1'b0;
  int restored_at = -1;
  longint start;
  int unsigned tracking_windows;
  bringup(1'b1);
  train_wl_rg();
  trained = current_codes();
  start_tracking(2000);

  // Reset while a probe code is live, or late in a window if none is seen
  start = cycles;
  while (cycles - start < 40000) begin
    wait_cycles(1);
    if (u_mc.block_owns_o && current_codes() != trained) begin
      probe_seen = 1'b1;
      break;
    end
  end
  if (!probe_seen) begin
    tb_note("no probe code seen inside a tracking window, resetting 20 cycles into one");
    while (!u_mc.block_owns_o && cycles - start < 80000) wait_cycles(1);
    wait_cycles(20);
  end
  $display("[tb] block reset with %0d codes away from the trained ones, request %0b", codes_count_diff(current_codes(), trained),
           phymstr_req);
  u_mc.aggressive_release = 1'b0;
  u_mc.traffic_enable = 1'b0;
  #(ClockPeriod / 4);
  // A probe's bursts may still wait for their captures, which the PHY model
  // drops as in reset_each
  flush_captures = 1'b1;
  u_phy.pending.delete();
  rst_n = 1'b0;
  for (int k = 1; k <= 8; k++) begin
    wait_cycles(1);
    #(ClockPeriod / 4);
    if (restored_at < 0 && current_codes() == trained) restored_at = k;
    if (!bus_back && phymstr_req !== 1'b1) begin
      bus_back = 1'b1;
      $display("[tb] request low after edge %0d of the reset (4 expected), codes restored after edge %0d (3 expected), %s", k, restored_at, codes_diff(current_codes(), trained));
      if (current_codes() != trained) tb_fail("the controller regains the bus before the codes are restored");
    end
    if (bus_back && current_codes() != trained) tb_fail($sformatf("codes at edge %0d of the reset: %s", k, codes_diff(current_codes(), trained)));
  end
  if (!bus_back) tb_fail("request still high 8 cycles into the block reset");
  if (restored_at > 3) tb_fail($sformatf("codes restored after edge %0d of the block reset, expected by edge 3", restored_at));
  rst_n = 1'b1;
  flush_captures = 1'b0;
  wait_cycles(6);

  // The DRAM left in MPR mode is reinitialized by firmware through the
  // controller, which the rank model takes directly here
  for (int k = 0; k < 7; k++) u_phy.u_rank.mr[k] = mr_values[k];
  wait_cycles(300);
  u_mc.aggressive_release = 1'b1;
  u_mc.traffic_enable = 1'b1;
  reprogram_after_block_reset();
  if (current_codes() != trained) tb_fail($sformatf("codes after the block reset: %s", codes_diff(current_codes(), trained)));

  // An error restores live from committed, which must still be the trained codes
  abort_idle_probe(trained, "abort after the block reset");

  // Tracking again, then the same probe against the codes of the last window end
  tracking_windows = u_mc.windows[1];
  start_tracking(2000);
  start = cycles;
  while (u_mc.windows[1] < tracking_windows + 3 && cycles - start < 40000) wait_cycles(1);
  if (u_mc.windows[1] < tracking_windows + 3) tb_fail("fewer than 3 tracking windows after the block reset");
  u_apb.write(RegCtrl, 32'h0);
  enable_tracking_job();
  wait_cycles(3000);
  committed = current_codes();
  $display("[tb] after tracking: %0d codes away from the trained ones", codes_count_diff(committed, trained));
  abort_idle_probe(committed, "abort after tracking");
  wait_cycles(500);
endtask
