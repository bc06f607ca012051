// Errors that come before a job's first progress record, and errors in a tracking pass

localparam int unsigned IdleTrackInterval = 3000;
localparam logic [31:0] UcodeIrqFailed = 32'h2;

function automatic int unsigned all_requests();
  return u_mc.requests[0] + u_mc.requests[1] + u_mc.requests[2];
endfunction

// Failed job 0 with reason 4 and the job cause, no window left, the record empty
task automatic expect_job0_failed(logic [31:0] allowed, string what, output logic [31:0] causes, output bit seen);
  logic [31:0] data;
  wait_job_causes(20000, what, causes, seen);
  if (!seen) return;
  finish_job(0, StateFailed, WhyRetry, allowed, what, causes);
  u_apb.read(RegUcodeIrq, data);
  if (data != UcodeIrqFailed) tb_fail($sformatf("%s: UCODE_IRQ 0x%0h, expected 0x%0h", what, data, UcodeIrqFailed));
  read_result(ResProgress, data);
  if (data != 0) tb_fail($sformatf("%s: progress record 0x%08h", what, data));
endtask

// A capture with no command outstanding while the sequencer idles. The error is
// answered as job 0 failed, with no window and no fallback.
task automatic stray_capture(string what);
  int unsigned base[NumErrClasses];
  int unsigned requests_before;
  logic [31:0] causes;
  logic [31:0] status;
  logic [31:0] patch_before;
  logic [31:0] last;
  bit seen;
  read_err_counts(base);
  if (PatchEnable) read_patch_status(patch_before);
  requests_before = all_requests();
  u_phy.stray_captures = 1;
  expect_job0_failed(32'd1 << IrqCaptureErr, what, causes, seen);
  if (!seen) return;
  if (!causes[IrqCaptureErr]) tb_fail($sformatf("%s: no CAPTURE_ERR", what));
  expect_new_errors(base, ErrCapture, 1, what);
  u_apb.read(RegErrLast, last);
  $display("[tb] %s: ERR_LAST class %0d PC 0x%03h", what, last[3:0], last[27:16]);
  if (!last[31] || last[3:0] != 4'(ErrCapture)) tb_fail($sformatf("%s: ERR_LAST 0x%08h", what, last));
  if (all_requests() != requests_before) tb_fail($sformatf("%s: a window was requested", what));
  if (PatchEnable) begin
    read_patch_status(status);
    if (status[3:0] != patch_before[3:0] || status[9] != patch_before[9]) begin
      tb_fail($sformatf("%s: PATCH_STATUS 0x%03h, was 0x%03h", what, status, patch_before));
    end
  end
  if (tlm_model != null && !tlm_stale) tlm_model.count_error(ErrCapture);
endtask

// The patched entry of command 1 fails before the job records itself: job 0 is
// reported, redirects go off, and the command written again ends DONE on the ROM
task automatic lost_command(phex_t image, int unsigned error_class, int at, string what);
  int unsigned base[NumErrClasses];
  int unsigned requests_before;
  int unsigned windows_before;
  logic [31:0] causes;
  logic [31:0] status;
  bit seen;
  read_err_counts(base);
  requests_before = all_requests();
  tlm_expect_job(JobWl);
  u_apb.write(RegCmd, JobWl);
  expect_job0_failed((32'd1 << IrqChecker) | (32'd1 << IrqPatchFallback), what, causes, seen);
  if (!seen) return;
  tlm_check(what);
  if (!causes[IrqChecker] || !causes[IrqPatchFallback]) tb_fail($sformatf("%s: IRQ_STATUS 0x%03h", what, causes));
  expect_new_errors(base, error_class, 1, what);
  expect_err_last(error_class, int'(OvlBase) + at, what);
  read_patch_status(status);
  if (status[3:0] != PatchStateFallback || !status[10] || status[9]) begin
    tb_fail($sformatf("%s: PATCH_STATUS 0x%03h, expected fallback with redirects off", what, status));
  end
  if (all_requests() != requests_before) tb_fail($sformatf("%s: a window was requested", what));

  // Firmware writes the command again
  windows_before = u_mc.windows[0];
  tlm_expect_job(JobWl);
  u_apb.write(RegCmd, JobWl);
  wait_job_causes(400000, {what, ", command again"}, causes, seen);
  if (!seen) return;
  finish_job(JobWl, StateDone, 0, '0, {what, ", command again"}, causes);
  tlm_check({what, ", command again"});
  expect_new_errors(base, error_class, 1, {what, ", command again"});
  if (u_mc.windows[0] - windows_before != 1)
    tb_fail($sformatf("%s: %0d training windows for the command again", what, u_mc.windows[0] - windows_before));
  check_wl_results(lane_mask_all);
  check_dram_modes();
endtask

// One capture lost in a tracking pass: no status, and the next passes run
task automatic tracking_pass_error();
  int unsigned base[NumErrClasses];
  int unsigned tracking_windows;
  logic [31:0] status_before;
  logic [31:0] status;
  logic [31:0] causes;
  logic [31:0] data;
  longint start;
  bit seen;
  read_err_counts(base);
  u_apb.read(RegStatus, status_before);
  start = cycles;
  while (phymstr_req !== 1'b1 && cycles - start < 2 * IdleTrackInterval) wait_cycles(1);
  if (phymstr_req !== 1'b1) begin
    tb_fail("tracking pass: no tracking request");
    return;
  end
  // The restore after the error may land while the other reads wait for their captures
  u_phy.restore_allowance = 1;
  u_phy.drop_captures = 1;
  wait_irq_bits(IrqJobMask | (32'd1 << IrqCaptureErr), 4000, causes, seen);
  wait_no_request();
  u_phy.restore_allowance = 0;
  wait_cycles(100);
  u_apb.read(RegIrqStatus, causes);
  u_apb.read(RegStatus, status);
  $display("[tb] tracking pass: STATUS 0x%08h IRQ_STATUS 0x%03h after the lost capture", status, causes);
  if (!causes[IrqCaptureErr]) tb_fail("tracking pass: no CAPTURE_ERR for the lost capture");
  if (causes & IrqJobMask) tb_fail($sformatf("tracking pass: job cause in IRQ_STATUS 0x%03h", causes));
  if (status[15:0] != status_before[15:0])
    tb_fail($sformatf("tracking pass: STATUS[15:0] 0x%04h, was 0x%04h", status[15:0], status_before[15:0]));
  if (status[StatusHalted]) tb_fail("tracking pass: sequencer halted");
  expect_new_errors(base, ErrCapture, 1, "tracking pass");
  clear_irq(causes & (32'd1 << IrqCaptureErr));

  // The next passes run
  tracking_windows = u_mc.windows[1];
  start = cycles;
  while (u_mc.windows[1] < tracking_windows + 2 && cycles - start < 4 * IdleTrackInterval) wait_cycles(1);
  if (u_mc.windows[1] < tracking_windows + 2) tb_fail("tracking pass: fewer than 2 tracking windows after the error");
  // The pass clears its record on the way back to the idle wait, after its window
  wait_no_request();
  wait_cycles(200);
  u_apb.read(RegIrqStatus, causes);
  u_apb.read(RegStatus, status);
  if (causes & (IrqJobMask | IrqErrorMask))
    tb_fail($sformatf("tracking pass: IRQ_STATUS 0x%03h after the next passes", causes));
  if (status[15:0] != status_before[15:0])
    tb_fail($sformatf("tracking pass: STATUS[15:0] 0x%04h after the next passes", status[15:0]));
  read_result(ResProgress, data);
  if (data != 0) tb_fail($sformatf("tracking pass: progress record 0x%08h between passes", data));
  check_dram_modes();
endtask

// A stray capture between two tracking passes, well clear of the next tick
task automatic stray_capture_between_passes(output bit placed);
  int unsigned tracking_windows = u_mc.windows[1];
  longint start = cycles;
  while (u_mc.windows[1] == tracking_windows && cycles - start < 2 * IdleTrackInterval) wait_cycles(1);
  wait_no_request();
  wait_cycles(200);
  placed = (u_mc.windows[1] != tracking_windows);
  if (!placed) tb_fail("no tracking window to place the stray capture after");
endtask

task automatic test_cmd_before_record();
  phex_t image;
  logic [31:0] causes;
  logic [31:0] status;
  bit ok;
  bit seen;
  bit placed;
  int dcmd;
  int jmp;
  int li;
  if (!PatchEnable) begin
    tb_fail("the lost-command test needs PatchEnable=1");
    return;
  end
  bringup(1'b1);
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
  load_patch("cmd_lost", 1, image, ok);
  if (!ok) return;
  dcmd = phex_find(image, OpDcmd);
  jmp  = phex_find(image, OpJmp);
  li   = phex_find(image, OpLi);
  if (dcmd < 0 || jmp < 0 || li < 0) begin
    tb_fail("cmd_lost: no LI, DCMD and JMP in the patch");
    return;
  end
  install_patch(image, "cmd_lost");
  tlm_set_patch(image);
  if (tlm_model == null || tlm_stale) tlm_start();

  // No command outstanding, redirects on
  stray_capture("stray capture at the idle wait");

  // A refresh with no window
  lost_command(image, ErrWindow, dcmd, "refresh before the record");

  // An undefined word in its place
  image[0] = 2;
  image[PhexImageBase+dcmd][30:26] = 5'h14;
  image[PhexImageBase+dcmd] = with_parity(image[PhexImageBase+dcmd]);
  image[3] = phex_crc(image);
  install_patch(image, "cmd_lost with an undefined word");
  tlm_set_patch(image);
  lost_command(image, ErrIllegal, dcmd, "undefined word before the record");

  // The refresh taken out, and the jump tagged for another block
  image[0] = 3;
  image[PhexImageBase+dcmd] = image[PhexImageBase+li];
  image[PhexImageBase+jmp][19:12] = image[PhexImageBase+jmp][19:12] ^ 8'h5A;
  image[PhexImageBase+jmp] = with_parity(image[PhexImageBase+jmp]);
  image[3] = phex_crc(image);
  install_patch(image, "cmd_lost with a wrong tag");
  tlm_set_patch(image);
  lost_command(image, ErrBlockLen, jmp, "wrong tag before the record");

  // Tracking: one error in a pass, counted but not reported
  u_mc.ack_delay[1]   = 4;
  u_mc.grant_bound[1] = 1000;
  u_apb.write(RegTrackGrantBound, 1000);
  u_apb.write(RegTrackInterval, IdleTrackInterval);
  u_apb.write(RegCtrl, 32'h2);
  enable_tracking_job();
  tracking_pass_error();

  // The count goes on: the pass's error and a stray capture stay below ERR_LIMIT 3,
  // and the next stray capture halts
  u_apb.write(RegErrLimit, 3);
  stray_capture_between_passes(placed);
  if (!placed) return;
  stray_capture("stray capture between passes");
  stray_capture_between_passes(placed);
  if (!placed) return;
  u_phy.stray_captures = 1;
  wait_job_causes(20000, "stray capture at ERR_LIMIT", causes, seen);
  if (!seen) return;
  wait_cycles(20);
  u_apb.read(RegIrqStatus, causes);
  u_apb.read(RegStatus, status);
  $display("[tb] stray capture at ERR_LIMIT: STATUS 0x%08h IRQ_STATUS 0x%03h", status, causes);
  if (status[15:0] != status_word(0, StateFailed, WhyHalted) || !status[StatusHalted]) begin
    tb_fail($sformatf(
            "stray capture at ERR_LIMIT: STATUS 0x%08h, expected job 0 halted with reason %0d", status, WhyHalted));
  end
  if (!causes[IrqFatal] || !causes[IrqJobFailed])
    tb_fail($sformatf("stray capture at ERR_LIMIT: IRQ_STATUS 0x%03h", causes));
  if (status[StatusWinHeld] || phymstr_req === 1'b1) tb_fail("stray capture at ERR_LIMIT: halted with a window");
  u_apb.write(RegCtrl, 32'h0);
  wait_cycles(500);
endtask

// A stray capture walked across the tracking tick, one cycle offset per interval.
// Where ERR_LAST puts the error decides what firmware must see. At the idle wait no
// command is outstanding, so job 0 fails with reason 4. From the entry of job_track
// to the end of the pass the error is in a tracking pass, so no status is written
// and the block must not hold a window afterwards. In the idle loop's own blocks
// after the wait has taken the tick the specification names no outcome, so those
// offsets are only counted.
task automatic test_track_tick_error();
  int unsigned span = 48;
  int unsigned pass_start;
  int unsigned pass_end;
  int unsigned counts[3];
  int unsigned reported[3];
  longint rises[$];
  longint gap;
  longint anchor;
  bit watching = 1'b1;
  logic [31:0] causes;
  logic [31:0] status_before;
  logic [31:0] status;
  logic [31:0] last;
  int unsigned from = 0;
  void'($value$plusargs("TICK_SPAN=%d", span));
  void'($value$plusargs("TICK_FROM=%d", from));
  bringup(1'b1);
  pass_start = rom_label("job_track");
  pass_end   = rom_label("trk_done") + 5;
  foreach (counts[k]) begin
    counts[k]   = 0;
    reported[k] = 0;
  end
  fork
    begin
      logic request_q = 1'b0;
      while (watching) begin
        wait_cycles(1);
        if (phymstr_req === 1'b1 && request_q !== 1'b1 && phymstr_type == 2'd0) rises.push_back(cycles);
        request_q = phymstr_req;
      end
    end
  join_none
  u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
  u_apb.write(RegErrLimit, 255);
  u_mc.ack_delay[1]   = 4;
  u_mc.grant_bound[1] = 1000;
  u_apb.write(RegTrackGrantBound, 1000);
  u_apb.write(RegTrackInterval, IdleTrackInterval);
  u_apb.write(RegCtrl, 32'h2);
  enable_tracking_job();
  while (rises.size() < 3 && cycles < 10 * IdleTrackInterval) wait_cycles(1);
  if (rises.size() < 3) begin
    tb_fail("tick error: fewer than three tracking requests");
    return;
  end
  gap = rises[2] - rises[1];
  anchor = rises[2];
  $display("[tb] tick error: tracking requests %0d cycles apart, pass from 0x%03h to 0x%03h", gap, pass_start,
           pass_end);

  for (int unsigned lead = from; lead <= span; lead++) begin
    longint target = anchor + gap - longint'(lead);
    int unsigned pc;
    int where;
    bit failed;
    string what = $sformatf("stray capture %0d cycles ahead of the tracking request", lead);
    if (cycles >= target - 1) begin
      tb_fail($sformatf("%s: the testbench is late", what));
      break;
    end
    u_apb.read(RegStatus, status_before);
    wait_cycles(int'(target - 1 - cycles));
    // A request pending at the error is withdrawn before its bound
    u_mc.allow_early_withdraw = 1'b1;
    u_phy.restore_allowance = 1;
    u_phy.stray_captures = 1;
    if ($test$plusargs("TICK_TRACE")) begin
      fork
        begin
          for (int k = 0; k < 80; k++) begin
            $display("[trace] cycle %0d req %b ack %b type %0d cap %b owns %b upd %b", cycles, phymstr_req,
                     phymstr_ack, phymstr_type, cap_valid, u_mc.block_owns_o, phyupd_req);
            wait_cycles(1);
          end
        end
      join_none
    end

    // Outcome once the recovery is over, then the next undisturbed request
    while (cycles < target + gap / 2) wait_cycles(1);
    u_phy.restore_allowance   = 0;
    u_mc.allow_early_withdraw = 1'b0;
    u_apb.read(RegIrqStatus, causes);
    u_apb.read(RegStatus, status);
    u_apb.read(RegErrLast, last);
    pc = last[27:16];
    failed = causes[IrqJobFailed];
    // The error that meets the pass's entry checkpoint logs the first word of
    // the pass and wins over the checkpoint, so that word counts as the loop
    if (pc > pass_start && pc < pass_end) where = 2;
    else if (pc == pass_start) where = 1;
    else if (pc >= rom_label("idle_track_event") && pc < rom_label("idle_tick") + 4) where = 1;
    else where = 0;
    counts[where]++;
    reported[where] += failed;
    if ($test$plusargs("TICK_VERBOSE") || lead % 8 == 0) begin
      $display("[tb] %s: ERR_LAST class %0d PC 0x%03h, STATUS 0x%04h, IRQ_STATUS 0x%03h", what, last[3:0], pc,
               status[15:0], causes);
    end
    if (status[StatusWinHeld] || phymstr_req === 1'b1) begin
      tb_fail($sformatf("%s: window request or window still held at the idle wait, STATUS 0x%08h", what, status));
    end
    if (!causes[IrqCaptureErr] || last[3:0] != 4'(ErrCapture)) begin
      tb_fail($sformatf("%s: IRQ_STATUS 0x%03h ERR_LAST 0x%08h, expected a capture error", what, causes, last));
    end
    if (causes & ((32'd1 << IrqJobDone) | (32'd1 << IrqFatal) | (32'd1 << IrqChecker))) begin
      tb_fail($sformatf("%s: IRQ_STATUS 0x%03h", what, causes));
    end
    if (where == 0 && (!failed || status[15:0] != status_word(0, StateFailed, WhyRetry))) begin
      tb_fail($sformatf(
              "%s: at the idle wait (PC 0x%03h), STATUS 0x%04h IRQ_STATUS 0x%03h, expected failed job 0",
              what,
              pc,
              status[15:0],
              causes
              ));
    end
    if (where == 2 && (failed || status[15:0] != status_before[15:0])) begin
      tb_fail($sformatf(
              "%s: in the pass (PC 0x%03h), STATUS 0x%04h IRQ_STATUS 0x%03h, expected no status",
              what,
              pc,
              status[15:0],
              causes
              ));
    end
    if (failed && status[15:0] != status_word(0, StateFailed, WhyRetry)) begin
      tb_fail($sformatf("%s: JOB_FAILED with STATUS 0x%04h", what, status[15:0]));
    end
    clear_irq(causes & (IrqJobMask | IrqErrorMask));
    while (rises[$] < target + gap / 2 && cycles < target + 2 * gap) wait_cycles(1);
    if (rises[$] < target + gap / 2) begin
      tb_fail($sformatf("%s: no tracking request in the next interval", what));
      while (rises[$] < target + gap / 2 && cycles < target + 3 * gap) wait_cycles(1);
      if (rises[$] < target + gap / 2) break;
      u_apb.read(RegIrqStatus, causes);
      $display("[tb] %s: next tracking request %0d cycles after the error, IRQ_STATUS 0x%03h", what, rises[$] - target,
               causes);
      clear_irq(causes & (IrqJobMask | IrqErrorMask));
    end
    anchor = rises[$];
  end
  watching = 1'b0;
  $display(
      "[tb] tick error: at the idle wait %0d (%0d reported), in the idle loop after the tick %0d (%0d reported), in the pass %0d (%0d reported)",
      counts[0], reported[0], counts[1], reported[1], counts[2], reported[2]);
  if (counts[0] == 0 || counts[2] == 0) tb_fail("tick error: the offsets do not reach both the idle wait and the pass");
  u_apb.write(RegCtrl, 32'h0);
  enable_tracking_job();
  wait_no_request();
  check_dram_modes();
endtask
