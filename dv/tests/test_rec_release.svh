// Recovery from a lost capture while refreshes are owed, at a long tRFC

localparam int unsigned OwedLimitReset = 6;

// Cycles after a refresh tick before the estimate counts it, since the tick's
// exact cycle after the grant is not visible at the ports
localparam int unsigned PaybackTickMargin = 4;

// Monitor of the faulted job
bit          payback_watch = 1'b0;
int unsigned payback_target = 0;
bit          payback_armed = 1'b0;
int          payback_owed_at_drop = -1;
bit          payback_owns_q = 1'b0;
bit          payback_req_q = 1'b0;
bit          payback_irq_q = 1'b0;
longint      payback_grant = -1;
int unsigned payback_window_refs = 0;
int unsigned payback_refs_after_error = 0;
int          payback_owed_at_fall = 0;
longint      payback_rises[$];
longint      payback_falls[$];
longint      payback_error_irq = -1;
longint      payback_error_fall = -1;
bit          payback_fatal_watch = 1'b0;
longint      payback_fatal_irq = -1;
logic        payback_fatal_req;
logic        payback_fatal_owns;

// Every STATUS read of the faulted job, and the first one that shows HALTED
// while the window is held
int unsigned payback_status_reads = 0;
int unsigned payback_halted_reads = 0;
int unsigned payback_held_halts = 0;
longint      payback_first_halted = -1;
longint      payback_held_cycle = -1;
logic [31:0] payback_held_status;
logic        payback_held_req;

// Refreshes due since the grant, at the grant and every T_REFI after it, less
// those the block has issued
function automatic int payback_owed_now();
  longint since;
  if (payback_grant < 0) return 0;
  since = cycles - payback_grant - PaybackTickMargin;
  if (since < 0) return -int'(payback_window_refs);
  return int'(since / timing.t_refi) + 1 - int'(payback_window_refs);
endfunction

always @(posedge clk) begin
  if (payback_watch) begin
    automatic bit owns = u_mc.block_owns_o;
    automatic bit req = (phymstr_req === 1'b1);
    automatic bit irq_now = (irq === 1'b1);

    // Window edges
    if (owns && !payback_owns_q) begin
      payback_grant = cycles;
      payback_window_refs = 0;
    end
    if (req && !payback_req_q) payback_rises.push_back(cycles);
    if (!req && payback_req_q) begin
      payback_falls.push_back(cycles);
      if (payback_error_irq >= 0 && payback_error_fall < 0) begin
        payback_error_fall = cycles;
        payback_owed_at_fall = payback_owed_now();
      end
    end

    // Refreshes by the block
    if (owns) begin
      for (int p = 0; p < NumPhases; p++) begin
        ddr_op_t op;
        op = decode(phy_cmd[p]);
        if (op.cmd == CmdRef) begin
          payback_window_refs++;
          if (payback_error_irq >= 0 && payback_error_fall < 0) payback_refs_after_error++;
        end
      end
    end

    // Lose the capture of the next MPR read while enough refreshes are owed. A
    // choice is withdrawn when the debt is paid before the sweep's next read.
    if (payback_armed && payback_owed_at_drop < 0 && u_phy.chosen_issue >= 0) begin
      payback_owed_at_drop = payback_owed_now();
    end else if (payback_owed_at_drop < 0) begin
      automatic bit enough = owns && payback_owed_now() >= int'(payback_target);
      if (enough && !payback_armed) u_phy.choose_capture(0, 0, 1'b1);
      if (!enough && payback_armed) u_phy.cancel_capture();
      payback_armed = enough;
    end

    // CAPTURE_ERR first, then FATAL once the test has enabled it alone
    if (irq_now && !payback_irq_q) begin
      if (payback_error_irq < 0) begin
        payback_error_irq = cycles;
      end else if (payback_fatal_watch && payback_fatal_irq < 0) begin
        payback_fatal_irq = cycles;
        payback_fatal_req = phymstr_req;
        payback_fatal_owns = owns;
      end
    end

    // STATUS reads
    if (psel && penable && pready === 1'b1 && !pwrite && paddr == RegStatus) begin
      payback_status_reads++;
      if (prdata[StatusHalted] === 1'b1) begin
        payback_halted_reads++;
        if (payback_first_halted < 0) payback_first_halted = cycles;
        if (prdata[StatusWinHeld] !== 1'b0 || phymstr_req !== 1'b0) begin
          payback_held_halts++;
          if (payback_held_cycle < 0) begin
            payback_held_cycle = cycles;
            payback_held_status = prdata;
            payback_held_req = phymstr_req;
          end
        end
      end
    end

    payback_owns_q = owns;
    payback_req_q = req;
    payback_irq_q = irq_now;
  end
end

function automatic void payback_start(int unsigned owed);
  payback_target = owed;
  payback_armed = 1'b0;
  payback_owed_at_drop = -1;
  payback_owns_q = u_mc.block_owns_o;
  payback_req_q = (phymstr_req === 1'b1);
  payback_irq_q = (irq === 1'b1);
  payback_grant = -1;
  payback_window_refs = 0;
  payback_refs_after_error = 0;
  payback_rises.delete();
  payback_falls.delete();
  payback_error_irq = -1;
  payback_error_fall = -1;
  payback_fatal_watch = 1'b0;
  payback_fatal_irq = -1;
  payback_status_reads = 0;
  payback_halted_reads = 0;
  payback_held_halts = 0;
  payback_first_halted = -1;
  payback_held_cycle = -1;
  payback_watch = 1'b1;
endfunction

// Cycles to pay owed refreshes back: one per tRFC, while one more falls due per tREFI
function automatic longint payback_cycles(int unsigned owed);
  return longint'(owed) * timing.t_rfc * timing.t_refi / (timing.t_refi - timing.t_rfc);
endfunction

function automatic longint first_after(longint queue[$], longint from);
  foreach (queue[i]) if (queue[i] > from) return queue[i];
  return -1;
endfunction

// The job runs at +T_REFI and +T_RFC (800 and 600) and loses the capture of
// one MPR read once +OWED refreshes are owed (4). +JOB is 3 for the read eye,
// run after leveling and gate at the reset timing, or 2 for the read gate. With
// ERR_LIMIT 1 the block may halt only after the window has ended, and with
// retries left the retry must start after that end and finish done.
task automatic test_rec_release();
  ddr_timing_t t;
  int unsigned refi = 800;
  int unsigned rfc = 600;
  int unsigned owed = 4;
  int unsigned job = JobReadEye;
  int unsigned retry_limit = 0;
  int unsigned err_limit = 1;
  int unsigned owed_limit = OwedLimitReset;
  int unsigned base[NumErrClasses];
  int unsigned windows_before;
  int unsigned requests_before;
  int unsigned quiet_requests;
  int unsigned mc_commands;
  int unsigned overlay_pcs;
  bit halt_case;
  bit error_handled = 1'b0;
  bit ended = 1'b0;
  bit seen;
  string job_name;
  string what;
  string stimulus;
  phy_codes_t codes_before;
  logic [31:0] status;
  logic [31:0] causes;
  logic [31:0] last;
  longint start;
  longint bound;
  longint retry_rise;

  void'($value$plusargs("T_REFI=%d", refi));
  void'($value$plusargs("T_RFC=%d", rfc));
  void'($value$plusargs("OWED=%d", owed));
  void'($value$plusargs("JOB=%d", job));
  void'($value$plusargs("RETRY_LIMIT=%d", retry_limit));
  void'($value$plusargs("ERR_LIMIT=%d", err_limit));
  void'($value$plusargs("REF_OWED_LIMIT=%d", owed_limit));
  halt_case = (err_limit == 1);
  if (!halt_case && (retry_limit == 0 || err_limit <= retry_limit)) begin
    tb_fail($sformatf("RETRY_LIMIT %0d and ERR_LIMIT %0d: neither a halt at the error nor a retry", retry_limit, err_limit));
    return;
  end
  job_name = (job == JobReadEye) ? "read eye" : (job == JobRg) ? "read gate" : $sformatf("command %0d", job);
  train_bringup(1'b1);

  // The read eye needs the gate in place to see its eyes
  if (job == JobReadEye) begin
    run_job(JobWl, 400000, 1'b0, overlay_pcs, seen);
    if (!seen) return;
    check_job_end(JobWl, StateDone, 0);
    run_job(JobRg, 400000, 1'b0, overlay_pcs, seen);
    if (!seen) return;
    check_job_end(JobRg, StateDone, 0);
  end

  t = default_timing();
  t.t_refi = refi;
  t.t_rfc = rfc;
  program_timing(t);
  u_apb.write(RegRetryLimit, retry_limit);
  u_apb.write(RegErrLimit, err_limit);
  u_apb.write(RegRefOwedLimit, owed_limit);
  u_apb.write(RegIrqEnable, 32'd1 << IrqCaptureErr);
  read_err_counts(base);
  windows_before = u_mc.windows[0];
  requests_before = u_mc.requests[0];
  codes_before = current_codes();
  what = $sformatf("%s, T_REFI %0d, T_RFC %0d, RETRY_LIMIT %0d, ERR_LIMIT %0d, %0d bursts per point", job_name, refi,
                   rfc, retry_limit, err_limit, train_bursts);
  $display("[tb] %s: %s, capture lost with %0d refreshes owed, REF_OWED_LIMIT %0d, payback of %0d owed takes about %0d cycles",
           test_name, what, owed, owed_limit, owed, payback_cycles(owed));

  // The faulted job, with STATUS read back to back from its command on
  u_phy.restore_allowance = 1;
  payback_start(owed);
  u_apb.write(RegCmd, job);
  start = cycles;
  bound = 2500000;
  while (!ended && cycles - start < bound) begin
    u_apb.read(RegStatus, status);
    if (!error_handled && payback_error_irq >= 0) begin
      u_apb.write(RegIrqEnable, 32'd1 << IrqFatal);
      payback_fatal_watch = 1'b1;
      // A +REF_OWED_LIMIT above 8 lets eight refreshes be owed without the sweep
      // pausing. The retry needs its pauses back, or the ninth tick ends it.
      if (owed_limit != OwedLimitReset) u_apb.write(RegRefOwedLimit, OwedLimitReset);
      error_handled = 1'b1;
    end
    if (status[StatusWinHeld] || phymstr_req === 1'b1) continue;
    if (status[StatusHalted]) ended = 1'b1;
    if (error_handled && status[7:0] == 8'(job) && status[11:8] inside {StateDone, StateFailed}) ended = 1'b1;
  end
  u_phy.restore_allowance = 0;

  // A quiet spell with STATUS still polled: no request, controller traffic
  quiet_requests = u_mc.requests[0] + u_mc.requests[1] + u_mc.requests[2];
  mc_commands = u_mc.mc_commands;
  start = cycles;
  while (cycles - start < (halt_case ? 20000 : 2000)) u_apb.read(RegStatus, status);
  payback_watch = 1'b0;

  stimulus = $sformatf("MPR read in cycle %0d lost its capture with %0d refreshes owed (CAPTURE_TIMEOUT %0d), CAPTURE_ERR on irq_o in cycle %0d",
                       u_phy.chosen_issue, payback_owed_at_drop, CaptureTimeoutReset, payback_error_irq);
  $display("[tb] %s: %s", what, stimulus);
  $display("[tb] %s: request rises %p, falls %p, %0d REF by the block from the error to the fall in cycle %0d (%0d owed then by the estimate)",
           what, payback_rises, payback_falls, payback_refs_after_error, payback_error_fall, payback_owed_at_fall);
  $display("[tb] %s: %0d STATUS reads, %0d showed HALTED (first in cycle %0d), FATAL on irq_o in cycle %0d, STATUS 0x%08h at the end",
           what, payback_status_reads, payback_halted_reads, payback_first_halted, payback_fatal_irq, status);

  // Stimulus
  if (!ended) tb_fail($sformatf("%s: the job neither halted nor ended within %0d cycles, STATUS 0x%08h", what, bound, status));
  if (u_phy.chosen_issue < 0 || !u_phy.chosen_dropped) begin
    tb_fail($sformatf("%s: no MPR read lost its capture", what));
    return;
  end
  if (payback_owed_at_drop < int'(owed)) begin
    tb_fail($sformatf("%s: %0d refreshes owed at the lost capture, %0d wanted", what, payback_owed_at_drop, owed));
  end
  if (payback_error_irq < 0) tb_fail($sformatf("%s: no CAPTURE_ERR on irq_o after the lost capture", what));
  if (payback_error_fall < 0) begin
    tb_fail($sformatf("%s: the window of the error never ended", what));
  end else if (payback_owed_at_fall != 0) begin
    tb_fail($sformatf("%s: %0d refreshes owed at the window end by the estimate, which must be 0 there, so the count at the lost capture is off",
                      what, payback_owed_at_fall));
  end else if (payback_refs_after_error < owed) begin
    tb_fail($sformatf("%s: %0d REF between the error and the window end, %0d were owed", what, payback_refs_after_error,
                      owed));
  end

  // Halt only with the window ended
  if (payback_held_cycle >= 0) begin
    tb_fail($sformatf("%s: %s. Expected HALTED only once the window has ended (WIN_HELD 0, dfi_phymstr_req_o low). Seen STATUS 0x%08h in cycle %0d with dfi_phymstr_req_o %0b (%0d such reads), the request falling in cycle %0d",
                      what, stimulus, payback_held_status, payback_held_cycle, payback_held_req, payback_held_halts,
                      payback_error_fall));
  end
  if (payback_fatal_irq >= 0 && (payback_fatal_req !== 1'b0 || payback_fatal_owns)) begin
    tb_fail($sformatf("%s: %s. Expected FATAL only once the window has ended. Seen FATAL on irq_o in cycle %0d with dfi_phymstr_req_o %0b, the request falling in cycle %0d",
                      what, stimulus, payback_fatal_irq, payback_fatal_req, payback_error_fall));
  end
  if (u_mc.requests[0] + u_mc.requests[1] + u_mc.requests[2] != quiet_requests) tb_fail($sformatf("%s: window request after the job", what));
  if (u_mc.mc_commands == mc_commands) tb_fail($sformatf("%s: no controller traffic after the job", what));

  expect_new_errors(base, ErrCapture, 1, what);
  u_apb.read(RegErrLast, last);
  if (!last[31] || last[3:0] != 4'(ErrCapture)) tb_fail($sformatf("%s: ERR_LAST 0x%08h, expected class CAPTURE", what, last));
  u_apb.read(RegIrqStatus, causes);
  if (!causes[IrqCaptureErr]) tb_fail($sformatf("%s: CAPTURE_ERR not in IRQ_STATUS 0x%03h", what, causes));
  if (causes & ((32'd1 << IrqChecker) | (32'd1 << IrqDfiErr) | (32'd1 << IrqPatchFallback))) begin
    tb_fail($sformatf("%s: IRQ_STATUS 0x%03h has an unexpected cause", what, causes));
  end
  check_dram_modes();

  if (halt_case) begin
    if (!status[StatusHalted] || status[15:0] != 16'((WhyHalted << 12) | (StateFailed << 8) | job)) begin
      tb_fail($sformatf("%s: STATUS 0x%08h, expected HALTED with job %0d failed for reason %0d", what, status, job, WhyHalted));
    end
    if (payback_fatal_irq < 0) tb_fail($sformatf("%s: no FATAL on irq_o", what));
    else if (payback_fatal_req === 1'b0 && !payback_fatal_owns && (payback_error_fall < 0 || payback_fatal_irq <= payback_error_fall)) begin
      tb_fail($sformatf("%s: FATAL on irq_o in cycle %0d, the window of the error ended in cycle %0d", what,
                        payback_fatal_irq, payback_error_fall));
    end
    if (u_mc.windows[0] - windows_before != 1 || u_mc.requests[0] - requests_before != 1) begin
      tb_fail($sformatf("%s: %0d requests and %0d training windows, expected the one of the error", what,
                        u_mc.requests[0] - requests_before, u_mc.windows[0] - windows_before));
    end
    if (current_codes() != codes_before) tb_fail($sformatf("%s: codes after the halt: %s", what, codes_diff(current_codes(), codes_before)));
  end else begin
    // The retry's request rises only after the old window's request has fallen
    retry_rise = first_after(payback_rises, payback_error_irq);
    $display("[tb] %s: old window ended in cycle %0d, the retry's request rose in cycle %0d", what, payback_error_fall,
             retry_rise);
    if (payback_halted_reads != 0 || payback_fatal_irq >= 0) tb_fail($sformatf("%s: halted with retries left", what));
    if (retry_rise < 0) begin
      tb_fail($sformatf("%s: no retry request after the error", what));
    end else if (payback_error_fall < 0 || retry_rise <= payback_error_fall) begin
      tb_fail($sformatf("%s: %s. Expected the retry's request after the old window's end. Seen it rise in cycle %0d, the old request falling in cycle %0d",
                        what, stimulus, retry_rise, payback_error_fall));
    end
    if (u_mc.windows[0] - windows_before != 2 || u_mc.requests[0] - requests_before != 2) begin
      tb_fail($sformatf("%s: %0d requests and %0d training windows, expected the one of the error and the retry", what,
                        u_mc.requests[0] - requests_before, u_mc.windows[0] - windows_before));
    end
    if (status[StatusHalted] || status[15:0] != 16'((StateDone << 8) | job)) begin
      tb_fail($sformatf("%s: STATUS 0x%08h, expected job %0d done", what, status, job));
    end else if (job == JobReadEye) begin
      check_read_results(lane_mask_all);
    end else if (job == JobRg) begin
      check_gate_results(lane_mask_all);
    end
    if (causes[IrqFatal] || causes[IrqJobFailed] || !causes[IrqJobDone]) begin
      tb_fail($sformatf("%s: IRQ_STATUS 0x%03h, expected JOB_DONE without FATAL or JOB_FAILED", what, causes));
    end
  end
  check_train_windows();
  wait_cycles(1000);
endtask
