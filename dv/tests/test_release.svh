// Frozen settings around WREL, event-wait bounds and block-end tags

localparam int unsigned WaitLimitReset = 262144;
localparam int unsigned ParamRace = 14;

// Address of a ROM label from the assembler's symbol file
function automatic int rom_label(string name);
  int fd;
  int code;
  string label;
  int addr;
  fd = $fopen($sformatf("%s/rom.sym", ucode_dir), "r");
  if (fd == 0) begin
    tb_fail($sformatf("cannot read %s/rom.sym", ucode_dir));
    return -1;
  end
  while (!$feof(fd)) begin
    code = $fscanf(fd, "%s %h\n", label, addr);
    if (code == 2 && label == name) begin
      $fclose(fd);
      return addr;
    end
  end
  $fclose(fd);
  tb_fail($sformatf("ROM label %s not in rom.sym", name));
  return -1;
endfunction

// Image offset of the first word with this opcode, from a given offset on
function automatic int phex_find(phex_t image, opcode_e op, int from = 0);
  for (int k = from; k < int'(image[2]); k++) begin
    if (image[PhexImageBase+k][30:26] == 5'(op)) return k;
  end
  return -1;
endfunction

task automatic expect_err_last(int unsigned error_class, int pc, string what);
  logic [31:0] last;
  u_apb.read(RegErrLast, last);
  $display("[tb] %s: ERR_LAST class %0d PC 0x%03h", what, last[3:0], last[27:16]);
  if (!last[31] || last[3:0] != 4'(error_class) || int'(last[27:16]) != pc) begin
    tb_fail($sformatf("%s: ERR_LAST 0x%08h, expected class %0d at PC 0x%03h", what, last, error_class, pc));
  end
endtask

task automatic read_err_counts(output int unsigned counts[NumErrClasses]);
  logic [31:0] data;
  counts[0] = 0;
  for (int c = 1; c < NumErrClasses; c++) begin
    u_apb.read(RegErrCount0 + 16'(4 * c), data);
    counts[c] = data[15:0];
  end
endtask

// Error counts grown by exactly the expected ones since before
task automatic expect_new_errors(int unsigned base[NumErrClasses], int unsigned error_class, int unsigned count,
                                 string what);
  int unsigned now[NumErrClasses];
  read_err_counts(now);
  for (int c = 1; c < NumErrClasses; c++) begin
    int unsigned expected = base[c] + ((c == error_class) ? count : 0);
    if (now[c] != expected) tb_fail($sformatf("%s: ERR_COUNT[%0d] = %0d, expected %0d", what, c, now[c], expected));
  end
endtask

// Release monitor: cycles between the last change of any code and the fall of
// the next granted request
bit          race_on = 1'b0;
bit          race_measured = 1'b0;
longint      race_change = -1;
longint      race_gap = -1;
phy_codes_t  race_codes_q;
bit          race_window_q = 1'b0;

always @(posedge clk) begin
  if (race_on) begin
    automatic bit window = (phymstr_req === 1'b1 && u_mc.block_owns_o) || (phyupd_req === 1'b1 && upd_granted);
    automatic bit request = (phymstr_req === 1'b1) || (phyupd_req === 1'b1);
    if (current_codes() !== race_codes_q) race_change = cycles;
    if (race_window_q && !request && race_change >= 0 && !race_measured) begin
      race_gap = cycles - race_change;
      race_measured = 1'b1;
    end
    race_window_q = window;
  end
  race_codes_q = current_codes();
end

task automatic race_arm();
  race_change = -1;
  race_gap = -1;
  race_measured = 1'b0;
  race_on = 1'b1;
endtask

// One job ending through the patched release. Writes ahead of the WREL land, and
// the window falls SETTLE or more after them; a write behind it is a WINDOW error at
// the MOVW, the codes go back to the committed ones and the ROM retries the job.
task automatic race_job(int unsigned job, phex_t image, bit after, logic [5:0] code, string what);
  int unsigned base[NumErrClasses];
  int unsigned windows_before = u_mc.windows[0] + u_mc.windows[1] + u_mc.windows[2];
  int unsigned windows;
  phy_codes_t pre_job;
  logic [31:0] causes;
  logic [31:0] status;
  logic [31:0] data;
  int movw;
  bit seen;
  movw = phex_find(image, OpMovW);
  if (movw < 0) begin
    tb_fail({what, ": no MOVW in the patch"});
    return;
  end
  read_err_counts(base);
  u_apb.write(RegParam0 + 16'(4 * ParamRace), code);
  pre_job = current_codes();
  tlm_expect_job(job);
  race_arm();
  u_apb.write(RegCmd, job);
  wait_job_causes(800000, what, causes, seen);
  if (!seen) return;
  finish_job(job, StateDone, 0, after ? ((32'd1 << IrqChecker) | (32'd1 << IrqPatchFallback)) : '0, what, causes);
  race_on = 1'b0;
  tlm_check(what);
  windows = u_mc.windows[0] + u_mc.windows[1] + u_mc.windows[2] - windows_before;
  read_patch_status(status);
  u_apb.read(RegRdVref0, data);
  $display("[tb] %s: %0d windows, rd_vref[0] %0d (was %0d), last release %0d cycles after a code change, SETTLE %0d",
           what, windows, rd_vref[0], pre_job[DelayW-1:0], race_gap, settle);
  if (data[5:0] != rd_vref[0]) tb_fail($sformatf("%s: RD_VREF[0] %0d, port %0d", what, data[5:0], rd_vref[0]));
  if (after) begin
    expect_new_errors(base, ErrWindow, 1, what);
    expect_err_last(ErrWindow, int'(OvlBase) + movw, what);
    if (!causes[IrqChecker] || !causes[IrqPatchFallback]) tb_fail($sformatf("%s: IRQ_STATUS 0x%03h", what, causes));
    if (rd_vref[0] != pre_job[DelayW-1:0]) tb_fail($sformatf("%s: rd_vref[0] %0d, the refused write landed", what, rd_vref[0]));
    if (status[3:0] != PatchStateFallback || status[9]) tb_fail($sformatf("%s: PATCH_STATUS 0x%03h, expected fallback", what, status));
    if (windows != 2) tb_fail($sformatf("%s: %0d windows, expected the refused one and the retry", what, windows));
  end else begin
    expect_new_errors(base, ErrNone, 0, what);
    if (rd_vref[0] != code) tb_fail($sformatf("%s: rd_vref[0] %0d, the write of %0d did not land", what, rd_vref[0], code));
    if (!race_measured || race_gap < longint'(settle)) begin
      tb_fail($sformatf("%s: window released %0d cycles after the write, SETTLE %0d", what, race_gap, settle));
    end
    if (status[3:0] != PatchStateActive || !status[9]) tb_fail($sformatf("%s: PATCH_STATUS 0x%03h", what, status));
    if (windows != 1) tb_fail($sformatf("%s: %0d windows, expected 1", what, windows));
  end
endtask

// A setting write two or one words ahead of the WREL, or one to three words
// behind it (+OFFSET), in an update window and then in a training window
task automatic test_release_setting_race();
  int offset = 1;
  string name;
  phex_t image;
  bit ok;
  bit after;
  logic [31:0] apply_lane1;
  void'($value$plusargs("OFFSET=%d", offset));
  case (offset)
    -2: name = "rel_race_m2";
    -1: name = "rel_race_m1";
    1: name = "rel_race_p1";
    2: name = "rel_race_p2";
    3: name = "rel_race_p3";
    default: begin
      tb_fail($sformatf("no race patch for +OFFSET=%0d", offset));
      return;
    end
  endcase
  after = offset > 0;
  bringup(1'b1);
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
  for (int k = ParamApply0; k < ParamApply0 + MaxLanes; k++) u_apb.write(RegParam0 + 16'(4 * k), 0);
  $display("[tb] setting write %0d words from the WREL (%s)", offset, name);

  // Update window: the release waits only for the checkpoint and SETTLE
  load_patch(name, 1, image, ok);
  if (!ok) return;
  install_patch(image, {name, " version 1"});
  tlm_set_patch(image);
  apply_lane1 = (32'd1 << 31) | (32'd21 << 16) | (32'd30 << 8) | 32'd25;
  u_apb.write(RegParam0 + 16'(4 * (ParamApply0 + 1)), apply_lane1);
  race_job(JobApply, image, after, 6'd42, "apply job");
  if (wr_dqs_dly[1] != 25 || rd_gate_dly[1] != 30 || rd_vref[1] != 21) tb_fail("apply job: lane 1 not applied");
  u_apb.write(RegParam0 + 16'(4 * (ParamApply0 + 1)), 0);

  // Training window, with MRS and owed refreshes ahead of the release. A fallback
  // left redirects off, so the patch comes back as a new version.
  if (after) begin
    load_patch(name, 2, image, ok);
    if (!ok) return;
    install_patch(image, {name, " version 2"});
    tlm_set_patch(image);
  end
  race_job(JobWl, image, after, 6'd43, "leveling job");
  check_wl_results(lane_mask_all);
  check_dram_modes();
  check_windows();
  wait_cycles(1000);
endtask

// Event waits of the ROM jobs run out at a WAIT_LIMIT of 64 cycles. Each expiry is a
// TIMEOUT at the WAITE, and the retry, with the limit back at its reset value, ends
// the job. The idle waits never expire, and a limit kept small fails the job after
// RETRY_LIMIT retries.
task automatic wait_bound_job(int unsigned job, string wait_label, bit model, string what);
  int unsigned base[NumErrClasses];
  int unsigned windows_before = u_mc.windows[0];
  logic [31:0] causes;
  logic [31:0] status;
  int pc;
  bit seen;
  pc = rom_label(wait_label) + 3;
  read_err_counts(base);
  if (model) begin
    tlm_expect_job(job);
    tlm_model.wait_expiries = 1;
  end
  // The restore after the expiry may land while bursts wait for their captures
  u_phy.restore_allowance = 1;
  u_apb.write(RegWaitLimit, 64);
  u_apb.write(RegCmd, job);
  wait_irq_bits(32'd1 << IrqChecker, 400000, causes, seen);
  u_apb.write(RegWaitLimit, WaitLimitReset);
  wait_cycles(4);
  u_phy.restore_allowance = 0;
  if (!seen) begin
    tb_fail({what, ": no CHECKER interrupt with WAIT_LIMIT 64"});
    return;
  end
  expect_err_last(ErrTimeout, pc, what);
  wait_job_causes(1000000, what, causes, seen);
  if (!seen) return;
  finish_job(job, StateDone, 0, 32'd1 << IrqChecker, what, causes);
  if (model) tlm_check(what);
  expect_new_errors(base, ErrTimeout, 1, what);
  if (u_mc.windows[0] - windows_before != 2) begin
    tb_fail($sformatf("%s: %0d training windows, expected the timed-out one and the retry", what,
                      u_mc.windows[0] - windows_before));
  end
  u_apb.read(RegStatus, status);
  if (status[StatusHalted]) tb_fail({what, ": sequencer halted"});
endtask

// The wait in sweep_pause lasts at most one sweep point, far below any limit that
// would let the sweep wait before it run. WAIT_LIMIT is set to 1 on the REF_OWED
// interrupt, after the refresh-owed event has ended the sweep wait and before the
// pause wait begins, so the pause wait runs out and the retry ends the job.
task automatic pause_wait_bound();
  int unsigned base[NumErrClasses];
  int unsigned windows_before = u_mc.windows[0];
  ddr_timing_t saved = timing;
  ddr_timing_t t = timing;
  logic [31:0] causes;
  longint start;
  bit seen;
  t.t_refi = 400;
  program_timing(t);
  u_apb.write(RegRefOwedLimit, 2);
  read_err_counts(base);
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask | (32'd1 << IrqRefOwed));
  u_phy.restore_allowance = 1;
  u_apb.write(RegCmd, JobWl);
  start = cycles;
  while (irq !== 1'b1 && cycles - start < 400000) wait_cycles(1);
  u_apb.write(RegWaitLimit, 1);
  u_apb.read(RegIrqStatus, causes);
  $display("[tb] pause wait: first interrupt %0d cycles after CMD, IRQ_STATUS 0x%03h", cycles - start, causes);
  if (!causes[IrqRefOwed] || (causes & (IrqJobMask | IrqErrorMask))) begin
    tb_fail($sformatf("pause wait: IRQ_STATUS 0x%03h, expected REF_OWED alone", causes));
  end
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
  wait_irq_bits(32'd1 << IrqChecker, 20000, causes, seen);
  u_apb.write(RegWaitLimit, WaitLimitReset);
  wait_cycles(4);
  u_phy.restore_allowance = 0;
  if (!seen) begin
    tb_fail("pause wait: no CHECKER interrupt with WAIT_LIMIT 1");
  end else begin
    expect_err_last(ErrTimeout, rom_label("sweep_pause") + 5, "pause wait");
    wait_job_causes(1000000, "pause wait", causes, seen);
    if (seen) begin
      finish_job(JobWl, StateDone, 0, 32'd1 << IrqChecker, "pause wait", causes);
      expect_new_errors(base, ErrTimeout, 1, "pause wait");
      if (u_mc.windows[0] - windows_before != 2) begin
        tb_fail($sformatf("pause wait: %0d training windows, expected the timed-out one and the retry",
                          u_mc.windows[0] - windows_before));
      end
      check_wl_results(lane_mask_all);
    end
  end
  clear_irq(32'd1 << IrqRefOwed);
  program_timing(saved);
  u_apb.write(RegRefOwedLimit, 6);
endtask

task automatic test_wait_bound();
  int unsigned base[NumErrClasses];
  logic [31:0] causes;
  logic [31:0] status;
  logic [31:0] data;
  int track_pc;
  int unsigned tracking_windows;
  longint start;
  bit seen;
  train_bringup(1'b1);
  u_apb.check(RegWaitLimit, WaitLimitReset, '1, "WAIT_LIMIT after reset");

  // Idle waits, with and without tracking, at the smallest limit
  read_err_counts(base);
  u_apb.write(RegWaitLimit, 1);
  wait_cycles(3000);
  u_apb.write(RegTrackInterval, 1000000);
  set_tracking(1'b1);
  wait_cycles(3000);
  set_tracking(1'b0);
  wait_cycles(100);
  expect_new_errors(base, ErrNone, 0, "idle waits at WAIT_LIMIT 1");
  u_apb.write(RegWaitLimit, WaitLimitReset);

  // Each job's sweep wait
  wait_bound_job(JobWl, "wl_wait", 1'b1, "leveling wait");
  check_wl_results(lane_mask_all);
  check_dram_modes();
  wait_bound_job(JobRg, "rg_wait", 1'b1, "gate wait");
  check_gate_results(lane_mask_all);
  check_dram_modes();
  wait_bound_job(JobReadEye, "re_wait", 1'b1, "read-eye wait");
  check_read_results(lane_mask_all);
  check_dram_modes();
  wait_bound_job(JobWriteEye, "we_wait", 1'b1, "write-eye wait");
  check_write_results(lane_mask_all);
  check_trained_modes();

  // The pause wait after a refresh-owed event
  pause_wait_bound();
  check_trained_modes();

  // A limit kept small: one retry, then the job fails with reason 4
  read_err_counts(base);
  u_apb.write(RegRetryLimit, 1);
  u_apb.write(RegErrLimit, 8);
  tlm_expect_job(JobWl);
  tlm_model.wait_expiries = 2;
  u_phy.restore_allowance = 2;
  u_apb.write(RegWaitLimit, 64);
  u_apb.write(RegCmd, JobWl);
  wait_job_causes(400000, "leveling wait kept small", causes, seen);
  u_apb.write(RegWaitLimit, WaitLimitReset);
  u_phy.restore_allowance = 0;
  if (seen) begin
    finish_job(JobWl, StateFailed, WhyRetry, 32'd1 << IrqChecker, "leveling wait kept small", causes);
    tlm_check("leveling wait kept small");
    expect_new_errors(base, ErrTimeout, 2, "leveling wait kept small");
    expect_err_last(ErrTimeout, rom_label("wl_wait") + 3, "leveling wait kept small");
    check_trained_modes();
  end
  u_apb.write(RegRetryLimit, 3);
  u_apb.write(RegErrLimit, 4);

  // The tracking pass's wait: recovery with no job running returns to the idle loop
  read_err_counts(base);
  track_pc = rom_label("trk_enter") + 4;
  u_mc.ack_delay[1] = 4;
  u_mc.grant_bound[1] = 1000;
  u_apb.write(RegTrackGrantBound, 1000);
  u_phy.restore_allowance = 1;
  u_apb.write(RegWaitLimit, 64);
  u_apb.write(RegTrackInterval, 3000);
  set_tracking(1'b1);
  wait_irq_bits(32'd1 << IrqChecker, 20000, causes, seen);
  u_apb.write(RegWaitLimit, WaitLimitReset);
  wait_cycles(4);
  u_phy.restore_allowance = 0;
  if (!seen) begin
    tb_fail("tracking wait: no CHECKER interrupt with WAIT_LIMIT 64");
  end else begin
    expect_err_last(ErrTimeout, track_pc, "tracking wait");
    clear_irq(causes);
    start = cycles;
    while (phymstr_req === 1'b1 && cycles - start < 4000) wait_cycles(1);
    wait_cycles(2);
    tracking_windows = u_mc.windows[1];
    start = cycles;
    while (u_mc.windows[1] < tracking_windows + 3 && cycles - start < 40000) wait_cycles(1);
    $display("[tb] tracking wait: %0d tracking windows up to the expiry, %0d after it", tracking_windows,
             u_mc.windows[1] - tracking_windows);
    if (u_mc.windows[1] < tracking_windows + 3) tb_fail("tracking wait: fewer than 3 tracking windows after the expiry");
  end
  set_tracking(1'b0);
  wait_no_request();
  expect_new_errors(base, ErrTimeout, 1, "tracking wait");
  u_apb.read(RegStatus, status);
  if (status[StatusHalted]) tb_fail("tracking wait: sequencer halted");
  check_trained_modes();
  u_apb.read(RegIrqStatus, data);
  if (data & IrqErrorMask) tb_fail($sformatf("IRQ_STATUS 0x%03h at the end", data));
  wait_cycles(1000);
endtask

// A block-ending CALL with the tag of another block: BLOCK_LEN at the CALL before
// the callee runs, fallback to the ROM and the retried job done
task automatic test_block_end_tag();
  phex_t image;
  int unsigned base[NumErrClasses];
  int unsigned windows_before;
  logic [31:0] causes;
  logic [31:0] status;
  logic [31:0] marker;
  logic [7:0] own_tag;
  logic [7:0] other_tag;
  int call;
  int sigs;
  int other;
  int unsigned overlay_pcs;
  bit ok;
  bit seen;
  bringup(1'b1);
  load_patch("tag_call", 1, image, ok);
  if (!ok) return;
  call = phex_find(image, OpCall);
  sigs = -1;
  for (int k = 0; k < call; k++) if (image[PhexImageBase+k][30:26] == 5'(OpSigS)) sigs = k;
  other = phex_find(image, OpSigS, call);
  if (call < 0 || sigs < 0 || other < 0) begin
    tb_fail("tag_call: no CALL between two blocks");
    return;
  end
  own_tag = image[PhexImageBase+sigs][7:0];
  other_tag = image[PhexImageBase+other][7:0];
  if (other_tag == own_tag) other_tag = own_tag ^ 8'h03;
  $display("[tb] CALL at 0x%03h: tag 0x%02h, block S 0x%04h, replaced by 0x%02h", int'(OvlBase) + call,
           image[PhexImageBase+call][19:12], image[PhexImageBase+sigs][15:0], other_tag);
  image[PhexImageBase+call][19:12] = other_tag;
  image[PhexImageBase+call] = with_parity(image[PhexImageBase+call]);
  image[3] = phex_crc(image);
  install_patch(image, "tag_call with a wrong tag");
  tlm_set_patch(image);

  read_err_counts(base);
  windows_before = u_mc.windows[0];
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
  tlm_expect_job(JobWl);
  u_apb.write(RegCmd, JobWl);
  wait_job_causes(800000, "wrong tag", causes, seen);
  if (!seen) return;
  finish_job(JobWl, StateDone, 0, (32'd1 << IrqChecker) | (32'd1 << IrqPatchFallback), "wrong tag", causes);
  tlm_check("wrong tag");
  expect_new_errors(base, ErrBlockLen, 1, "wrong tag");
  expect_err_last(ErrBlockLen, int'(OvlBase) + call, "wrong tag");
  if (!causes[IrqPatchFallback]) tb_fail("wrong tag: no PATCH_FALLBACK");
  read_patch_status(status);
  if (status[3:0] != PatchStateFallback || status[9]) tb_fail($sformatf("wrong tag: PATCH_STATUS 0x%03h", status));
  if (u_mc.windows[0] - windows_before != 2) tb_fail($sformatf("wrong tag: %0d training windows, expected 2",
                                                               u_mc.windows[0] - windows_before));
  check_wl_results(lane_mask_all);
  check_dram_modes();

  // The next job runs from the ROM alone
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
  clean_wl_job("job after the fallback", marker, overlay_pcs, 1'b0);
  if (overlay_pcs != 0) tb_fail("PC seen in the overlay after the fallback");
  expect_new_errors(base, ErrBlockLen, 1, "job after the fallback");
  wait_cycles(500);
endtask

// An idle wait outside the protected range: ILLEGAL at its decode, so the job's
// DONE in the same block is dropped and the ROM retries the job
task automatic test_idle_wait_overlay();
  phex_t image;
  int unsigned base[NumErrClasses];
  int unsigned windows_before;
  logic [31:0] causes;
  logic [31:0] status;
  int waite;
  bit ok;
  bit seen;
  bringup(1'b1);
  load_patch("rel_wait", 1, image, ok);
  if (!ok) return;
  waite = phex_find(image, OpWaitEvent);
  if (waite < 0) begin
    tb_fail("rel_wait: no WAITE");
    return;
  end
  image[PhexImageBase+waite][25] = 1'b1;
  image[PhexImageBase+waite] = with_parity(image[PhexImageBase+waite]);
  image[3] = phex_crc(image);
  install_patch(image, "rel_wait with an idle wait");
  tlm_set_patch(image);

  read_err_counts(base);
  windows_before = u_mc.windows[0];
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
  tlm_expect_job(JobWl);
  u_apb.write(RegCmd, JobWl);
  wait_job_causes(800000, "idle wait in the overlay", causes, seen);
  if (!seen) return;
  finish_job(JobWl, StateDone, 0, (32'd1 << IrqChecker) | (32'd1 << IrqPatchFallback), "idle wait in the overlay",
             causes);
  tlm_check("idle wait in the overlay");
  expect_new_errors(base, ErrIllegal, 1, "idle wait in the overlay");
  expect_err_last(ErrIllegal, int'(OvlBase) + waite, "idle wait in the overlay");
  read_patch_status(status);
  if (status[3:0] != PatchStateFallback || status[9]) tb_fail($sformatf("idle wait in the overlay: PATCH_STATUS 0x%03h", status));
  if (u_mc.windows[0] - windows_before != 2) tb_fail($sformatf("idle wait in the overlay: %0d training windows, expected 2",
                                                               u_mc.windows[0] - windows_before));
  check_wl_results(lane_mask_all);
  check_dram_modes();
  wait_cycles(500);
endtask
