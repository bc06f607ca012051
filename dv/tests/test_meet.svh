// Requests that meet on one register or resource, DFI errors and the interrupt causes

localparam int unsigned ApplyJob = 7;
localparam int unsigned UnknownJob = 8'h99;
localparam int unsigned ApplyParamLane0 = 11;

function automatic logic [15:0] status_word(int unsigned job, int unsigned state, int unsigned why);
  return 16'((why << 12) | (state << 8) | job);
endfunction

// Both resets, then what firmware programs at bring-up. Only called while no window
// is requested, so the DRAM is in normal mode.
task automatic fresh_block();
  apply_resets();
  restore_config();
endtask

// Wait until one of the job causes is set
task automatic wait_for_job_causes(longint bound, output logic [31:0] causes, output bit seen);
  wait_irq_bits(IrqJobMask, bound, causes, seen);
endtask

// A single switch from one outcome to the other along a sweep, both outcomes seen
function automatic bit single_switch(bit outcome[$], output int first_late);
  first_late = -1;
  foreach (outcome[i]) begin
    if (outcome[i] && first_late < 0) first_late = i;
    if (!outcome[i] && first_late >= 0) return 1'b0;
  end
  return first_late > 0;
endfunction

// ---------------------------------------------------------------------------
// DFI errors

// The controller drives a command inside a training window. The block raises and
// counts a DFI error, the recovery gives the window back and retries the job.
// +VIOLATE_EVERY repeats the violation in every window until the retries run out,
// and +VIOLATE_HALT lowers ERR_LIMIT so that the second error halts the sequencer.
task automatic test_dfi_violation();
  bit seen;
  bit every = $test$plusargs("VIOLATE_EVERY") || $test$plusargs("VIOLATE_HALT");
  bit halt = $test$plusargs("VIOLATE_HALT");
  bit rearm = every;
  int unsigned retry_limit = 2;
  int unsigned attempts;
  logic [31:0] causes;
  logic [31:0] status;
  logic [31:0] data;
  bringup(1'b1);
  u_apb.write(RegIrqEnable, IrqJobMask);
  u_apb.write(RegRetryLimit, retry_limit);
  if (halt) u_apb.write(RegErrLimit, 2);
  u_mc.violate_at = 200;
  fork
    begin
      // Arm the violation again for every new window
      int unsigned seen_requests = 0;
      while (rearm) begin
        wait_cycles(1);
        if (u_mc.requests[0] != seen_requests) begin
          seen_requests = u_mc.requests[0];
          u_mc.violated = 1'b0;
        end
      end
    end
  join_none
  u_apb.write(RegCmd, JobWl);
  wait_for_job_causes(800000, causes, seen);
  rearm = 1'b0;
  if (!seen) begin
    tb_fail("dfi_violation: the job did not end");
    return;
  end

  // The release may still run out its timings after the status word
  u_apb.read(RegStatus, status);
  for (int k = 0; k < 2000 && status[StatusWinHeld]; k++) u_apb.read(RegStatus, status);
  wait_cycles(20);
  u_apb.read(RegIrqStatus, causes);
  u_apb.read(RegStatus, status);
  attempts = halt ? 2 : every ? retry_limit + 1 : 2;
  $display("[tb] dfi_violation: IRQ_STATUS 0x%03h STATUS 0x%08h, %0d violations, %0d requests, %0d windows",
           causes, status, u_mc.violations_driven, u_mc.requests[0], u_mc.windows[0]);

  if (!causes[IrqDfiErr]) tb_fail($sformatf("IRQ_STATUS 0x%03h without DFI_ERR", causes));
  if (causes[IrqPatchFallback] || causes[IrqChecker]) begin
    tb_fail($sformatf("IRQ_STATUS 0x%03h: fallback or checker cause for a DFI error", causes));
  end
  u_apb.read(RegErrCount0 + 16'(4 * ErrDfi), data);
  if (data != u_mc.violations_driven) begin
    tb_fail($sformatf("ERR_COUNT[DFI] %0d for %0d violations", data, u_mc.violations_driven));
  end
  u_apb.read(RegErrFirst, data);
  if (!data[31] || data[3:0] != ErrDfi) tb_fail($sformatf("ERR_FIRST 0x%08h, expected class %0d", data, ErrDfi));
  if (u_mc.violations_driven != (every ? attempts : 1)) begin
    tb_fail($sformatf("%0d violations driven, expected %0d", u_mc.violations_driven, every ? attempts : 1));
  end
  if (u_mc.windows[0] != attempts || u_mc.requests[0] != attempts) begin
    tb_fail($sformatf("%0d requests and %0d training windows, expected %0d of each", u_mc.requests[0],
                      u_mc.windows[0], attempts));
  end
  if (status[StatusWinHeld]) tb_fail("window still held after the job end");

  if (halt) begin
    if (status[15:0] != status_word(JobWl, StateFailed, WhyHalted) || !status[StatusHalted] || !causes[IrqFatal]) begin
      tb_fail($sformatf("STATUS 0x%08h IRQ_STATUS 0x%03h, expected a halt with reason %0d", status, causes, WhyHalted));
    end
  end else if (every) begin
    if (status[15:0] != status_word(JobWl, StateFailed, WhyRetry) || status[StatusHalted]) begin
      tb_fail($sformatf("STATUS 0x%08h, expected job %0d failed with reason %0d", status, JobWl, WhyRetry));
    end
  end else begin
    if (status[15:0] != status_word(JobWl, StateDone, 0) || status[StatusHalted]) begin
      tb_fail($sformatf("STATUS 0x%08h, expected job %0d done after the retry", status, JobWl));
    end else begin
      check_wl_results(lane_mask_all);
    end
  end
  if (causes[IrqJobDone] == (halt || every)) begin
    tb_fail($sformatf("IRQ_STATUS 0x%03h: JOB_DONE does not match the outcome", causes));
  end
  check_dram_modes();
  clear_irq(causes);
  u_apb.check(RegIrqStatus, 0, '1, "IRQ_STATUS after write-1-to-clear");
  wait_cycles(1000);
endtask

// ---------------------------------------------------------------------------
// Register writes in the cycle the microcode reads them

// Command 7 reads PARAM11 once for lane 0. A write to PARAM11 walks one cycle at a
// time across that read, and lane 0 must take exactly the old or the new word.
task automatic test_meet_param_read();
  bit late[$];
  int first_late;
  logic [31:0] causes;
  logic [31:0] data;
  bit seen;
  bringup(1'b0);
  u_mc.ack_mode[2] = u_mc.AckDelay;
  u_mc.ack_delay[2] = 6;
  u_apb.write(RegIrqEnable, 0);
  for (int k = ApplyParamLane0 + 1; k < 16; k++) u_apb.write(RegParam0 + 16'(4 * k), 0);
  for (int d = 2; d <= 120; d++) begin
    logic [31:0] word_old = 32'h8000_0000 | {10'(0), 6'($urandom), 2'(0), 6'($urandom), 2'(0), 6'($urandom)};
    logic [31:0] word_new = word_old ^ 32'h003F_3F3F;
    logic [17:0] lane0;
    longint start;
    u_apb.write(RegParam0 + 16'(4 * ApplyParamLane0), word_old);
    clear_irq(IrqAllCauses);
    start = cycles;
    u_apb.write(RegCmd, ApplyJob);
    if (d > int'(cycles - start)) wait_cycles(d - int'(cycles - start));
    u_apb.write(RegParam0 + 16'(4 * ApplyParamLane0), word_new);
    wait_for_job_causes(5000, causes, seen);
    if (!seen || causes[IrqJobFailed]) begin
      tb_fail($sformatf("param read, write %0d cycles after CMD: command 7 did not end as done (IRQ_STATUS 0x%03h)",
                        d, causes));
      continue;
    end
    for (int k = 0; k < 3; k++) begin
      logic [15:0] addrs[3] = '{RegWrDqs0, RegRdGate0, RegRdVref0};
      u_apb.read(addrs[k], data);
      lane0[6*k+:6] = data[5:0];
    end
    if (lane0 == {word_old[21:16], word_old[13:8], word_old[5:0]}) late.push_back(1'b1);
    else if (lane0 == {word_new[21:16], word_new[13:8], word_new[5:0]}) late.push_back(1'b0);
    else tb_fail($sformatf("param read, write %0d cycles after CMD: lane 0 codes 0x%05h are neither word", d, lane0));
    u_apb.check(RegParam0 + 16'(4 * ApplyParamLane0), word_new, '1, "PARAM11 after the write");
  end
  if (!single_switch(late, first_late)) begin
    tb_fail("param read: the old and new words do not split the sweep at one cycle");
  end else begin
    $display("[tb] meet_param_read: writes up to %0d cycles after CMD were read, later ones were not", first_late + 1);
  end
endtask

// A second CMD write walks across the microcode's read of CMD for the first one.
// Command 6 ends as done and the unsupported command as failed, so IRQ_STATUS tells
// which code the first dispatch read. The second write's event is never lost.
task automatic test_meet_cmd_read();
  bit late[$];
  int first_late;
  logic [31:0] causes;
  logic [31:0] status;
  bringup(1'b0);
  u_apb.write(RegIrqEnable, 0);
  for (int d = 2; d <= 40; d++) begin
    longint start;
    clear_irq(IrqAllCauses);
    start = cycles;
    u_apb.write(RegCmd, JobTrack);
    if (d > int'(cycles - start)) wait_cycles(d - int'(cycles - start));
    u_apb.write(RegCmd, UnknownJob);
    wait_cycles(400);
    u_apb.read(RegIrqStatus, causes);
    u_apb.read(RegStatus, status);
    if (status[15:0] != status_word(UnknownJob, StateFailed, WhyUnsupported) || !causes[IrqJobFailed]) begin
      tb_fail($sformatf("cmd read, write %0d cycles after the first: STATUS 0x%04h IRQ_STATUS 0x%03h, %s", d,
                        status[15:0], causes, "the second command did not run last"));
    end
    late.push_back(causes[IrqJobDone]);
  end
  if (!single_switch(late, first_late)) begin
    tb_fail("cmd read: the old and new codes do not split the sweep at one cycle");
  end else begin
    $display("[tb] meet_cmd_read: second writes up to %0d cycles after the first replaced the code read",
             first_late + 1);
  end
endtask

// ---------------------------------------------------------------------------
// APB reads of a result address while the buffer drains to it

// Leveling jobs against new ground truth, with the lane words polled back to back.
// Every read returns the word before the job or the job's own, never anything else,
// and never the old word once the new one was seen.
task automatic test_meet_result_drain();
  bit seen;
  int unsigned overlay_pcs;
  logic [31:0] causes;
  bringup(1'b1);
  train_wl("first leveling");
  for (int run = 0; run < 3; run++) begin
    int unsigned lane = $urandom_range(0, NumLanes - 1);
    logic [31:0] old_word;
    logic [31:0] new_word;
    logic [31:0] progress;
    logic [31:0] word;
    logic [31:0] polled[$];
    longint start;
    u_phy.randomize_truth(seed + 17 * (run + 1), 0);
    read_result(ResWl + lane, old_word);
    u_apb.write(RegCmd, JobWl);
    start = cycles;
    if (run == 1) wait_cycles(1);
    while (irq !== 1'b1 && cycles - start < 400000) begin
      read_result(ResWl + lane, word);
      polled.push_back(word);
    end
    check_job_end(JobWl, StateDone, 0);
    read_result(ResWl + lane, new_word);
    read_result(ResProgress, progress);
    if (progress != 0) tb_fail($sformatf("progress record 0x%08h after the job end", progress));
    begin
      int olds = 0;
      int news = 0;
      foreach (polled[i]) begin
        if (polled[i] === old_word) begin
          olds++;
          if (news != 0) tb_fail($sformatf("result drain: lane %0d read the old word after the new one", lane));
        end else if (polled[i] === new_word) begin
          news++;
        end else begin
          tb_fail($sformatf("result drain: lane %0d read 0x%08h, neither 0x%08h nor 0x%08h", lane, polled[i],
                            old_word, new_word));
        end
      end
      $display("[tb] meet_result_drain: lane %0d, %0d reads of the old word 0x%08h, %0d of the new 0x%08h", lane,
               olds, old_word, news, new_word);
      if (old_word == new_word) tb_note($sformatf("run %0d: the new ground truth gave the same lane word", run));
      else if (news == 0) tb_fail("result drain: the new word was never read before JOB_DONE was seen");
    end
  end
endtask

// ---------------------------------------------------------------------------
// Events that meet a running job

// CMD written while leveling runs: the job is not disturbed and the command runs
// when the job is back at its idle wait
task automatic test_meet_cmd_during_job();
  logic [31:0] status;
  logic [15:0] words[$];
  longint start;
  bringup(1'b1);
  u_apb.write(RegIrqEnable, 0);
  u_apb.write(RegCmd, JobWl);
  wait_cycles(1500 + $urandom_range(0, 1500));
  if (block_owns !== 1'b1) tb_fail("cmd during job: leveling does not own the bus when CMD is written");
  u_apb.write(RegCmd, JobTrack);
  start = cycles;
  words.push_back(16'hFFFF);
  while (cycles - start < 400000) begin
    u_apb.read(RegStatus, status);
    if (status[15:0] != words[$]) words.push_back(status[15:0]);
    if (status[15:0] == status_word(JobTrack, StateDone, 0)) break;
  end
  foreach (words[i]) if (i > 0) $display("[tb] meet_cmd_during_job: STATUS[15:0] 0x%04h", words[i]);
  begin
    int wl_done = -1;
    int track_done = -1;
    foreach (words[i]) begin
      if (words[i] == status_word(JobWl, StateDone, 0) && wl_done < 0) wl_done = i;
      if (words[i] == status_word(JobTrack, StateDone, 0) && track_done < 0) track_done = i;
      if (words[i][7:0] == JobWl && words[i][11:8] == StateFailed) tb_fail("cmd during job: leveling failed");
    end
    if (wl_done < 0 || track_done < 0 || track_done < wl_done) begin
      tb_fail("cmd during job: leveling did not end as done before command 6 ran");
    end
  end
  u_apb.check(RegCmd, JobTrack, '1, "CMD");
  check_wl_results(lane_mask_all);
  check_no_errors();
  wait_cycles(500);
endtask

// Tracking ticks during a leveling job are held and taken at the next idle wait
task automatic test_meet_track_during_job();
  int unsigned interval = 4000;
  longint track_requests[$];
  longint cmd_time;
  longint release_time = -1;
  longint previous;
  int unsigned windows_before;
  bit seen;
  logic [31:0] causes;
  bit watching = 1'b1;
  bringup(1'b1);
  u_mc.ack_mode[1] = u_mc.AckDelay;
  u_mc.ack_delay[1] = 4;
  u_mc.grant_bound[1] = 64;
  fork
    begin
      logic req_before = 1'b0;
      while (watching) begin
        wait_cycles(1);
        if (phymstr_req === 1'b1 && req_before !== 1'b1 && phymstr_type == 2'd0) track_requests.push_back(cycles);
        req_before = phymstr_req;
      end
    end
  join_none
  u_apb.write(RegTrackInterval, interval);
  u_apb.write(RegCtrl, 32'h2);
  u_apb.write(RegCmd, JobTrack);
  wait_for_job_causes(2000, causes, seen);
  clear_irq(causes);

  // Start leveling as soon as a tracking window has ended
  while (track_requests.size() == 0 && cycles < 100000) wait_cycles(1);
  wait_cycles(1);
  while (phymstr_req === 1'b1) wait_cycles(1);
  previous = track_requests[$];
  windows_before = u_mc.windows[0];
  cmd_time = cycles;
  u_apb.write(RegCmd, JobWl);
  while (u_mc.windows[0] == windows_before && cycles - cmd_time < 400000) wait_cycles(1);
  release_time = cycles;
  wait_irq(4000, seen);
  begin
    logic [31:0] first;
    logic [31:0] last;
    u_apb.read(RegErrFirst, first);
    u_apb.read(RegErrLast, last);
    if (first[31]) begin
      tb_fail($sformatf("track during job: error logged, ERR_FIRST class %0d PC 0x%03h, ERR_LAST class %0d PC 0x%03h",
                        first[3:0], first[27:16], last[3:0], last[27:16]));
    end
  end
  check_job_end(JobWl, StateDone, 0);
  wait_cycles(interval);
  watching = 1'b0;

  foreach (track_requests[i]) $display("[tb] meet_track_during_job: tracking request at cycle %0d", track_requests[i]);
  $display("[tb] meet_track_during_job: leveling from cycle %0d, window released at %0d", cmd_time, release_time);
  if (previous + interval >= release_time) tb_fail("track during job: no tracking tick fell inside the leveling job");
  begin
    longint first_after = -1;
    foreach (track_requests[i]) begin
      if (track_requests[i] > cmd_time && track_requests[i] < release_time) begin
        tb_fail($sformatf("track during job: tracking request at cycle %0d inside the leveling job",
                          track_requests[i]));
      end
      if (track_requests[i] >= release_time && first_after < 0) first_after = track_requests[i];
    end
    if (first_after < 0 || first_after - release_time > 400) begin
      tb_fail($sformatf("track during job: first tracking request %0d cycles after the leveling release",
                        first_after - release_time));
    end
  end
  u_apb.write(RegCtrl, 0);
  u_apb.write(RegCmd, JobTrack);
  wait_cycles(500);
endtask

// A tracking tick and command 6 end the same idle wait. The command's job runs
// first, and the tracking pass follows at the next idle wait instead of an
// interval later. The command write is timed from the tick period and the
// write-to-event latency measured on the enable command, and moved until both
// events land in one cycle.
task automatic test_meet_track_with_cmd();
  int unsigned interval = 3000;
  int unsigned attempts = 0;
  longint track_requests[$];
  longint ticks[$];
  longint cmd_events[$];
  longint issue;
  longint latency;
  longint target;
  longint both_at = -1;
  logic [31:0] causes;
  bit seen;
  bit watching = 1'b1;
`ifdef CPT_GATE_LEVEL
  // The tick and command events are nets inside the RTL
  tb_fail("meet_track_with_cmd runs on the RTL only");
  return;
`endif
  bringup(1'b1);
  u_mc.ack_mode[1] = u_mc.AckDelay;
  u_mc.ack_delay[1] = 4;
  u_mc.grant_bound[1] = 64;
  fork
    begin
      logic req_before = 1'b0;
      while (watching) begin
        wait_cycles(1);
        if (phymstr_req === 1'b1 && req_before !== 1'b1 && phymstr_type == 2'd0) track_requests.push_back(cycles);
        req_before = phymstr_req;
`ifndef CPT_GATE_LEVEL
        if (dut.track_tick === 1'b1) ticks.push_back(cycles);
        if (dut.cmd_evt === 1'b1) cmd_events.push_back(cycles);
        if (dut.track_tick === 1'b1 && dut.cmd_evt === 1'b1) both_at = cycles;
`endif
      end
    end
  join_none
  u_apb.write(RegTrackInterval, interval);
  u_apb.write(RegCtrl, 32'h2);
  issue = cycles;
  u_apb.write(RegCmd, JobTrack);
  wait_for_job_causes(2000, causes, seen);
  clear_irq(causes);
  latency = cmd_events[$] - issue;

  while (both_at < 0 && attempts < 8) begin
    while (ticks.size() == 0) wait_cycles(1);
    target = ticks[$] + 2 * interval;
    while (cycles < target - latency) wait_cycles(1);
    issue = cycles;
    u_apb.write(RegCmd, JobTrack);
    wait_for_job_causes(2000, causes, seen);
    clear_irq(causes);
    if (both_at < 0) latency += cmd_events[$] - ticks[$];
    attempts++;
  end
  if (both_at < 0) begin
    tb_fail($sformatf("track with cmd: no command event met a tick in %0d attempts", attempts));
  end else begin
    longint first_after = -1;
    logic [31:0] status;
    u_apb.read(RegStatus, status);
    if (status[15:0] != status_word(JobTrack, StateDone, 0)) begin
      tb_fail($sformatf("track with cmd: STATUS 0x%08h after command 6", status));
    end
    wait_cycles(interval / 2);
    foreach (track_requests[i]) begin
      if (track_requests[i] > both_at && first_after < 0) first_after = track_requests[i];
    end
    $display("[tb] meet_track_with_cmd: tick and command event at cycle %0d after %0d attempts, next tracking request at %0d",
             both_at, attempts, first_after);
    if (first_after < 0) begin
      tb_fail($sformatf("track with cmd: no tracking request within %0d cycles of the tick that met the command",
                        cycles - both_at));
    end else if (first_after - both_at > 400) begin
      tb_fail($sformatf("track with cmd: first tracking request %0d cycles after the tick that met the command",
                        first_after - both_at));
    end
  end
  watching = 1'b0;
  check_no_errors();
  u_apb.write(RegCtrl, 0);
  u_apb.write(RegCmd, JobTrack);
  wait_cycles(500);
endtask

// ---------------------------------------------------------------------------
// Aborts

task automatic expect_abort_outcome(string what);
  logic [31:0] status;
  logic [31:0] causes;
  logic [31:0] data;
  u_apb.read(RegStatus, status);
  u_apb.read(RegIrqStatus, causes);
  if (status[15:0] != status_word(0, StateFailed, WhyAbort) || status[StatusHalted]) begin
    tb_fail($sformatf("%s: STATUS 0x%08h, expected failed job 0 with reason %0d", what, status, WhyAbort));
  end
  if (!causes[IrqJobFailed] || causes[IrqJobDone] || causes[IrqChecker] || causes[IrqPatchFallback] ||
      causes[IrqFatal]) begin
    tb_fail($sformatf("%s: IRQ_STATUS 0x%03h, expected JOB_FAILED alone among the job and error causes", what, causes));
  end
  u_apb.read(RegErrCount0 + 16'(4 * ErrAbort), data);
  if (data != 1) tb_fail($sformatf("%s: ERR_COUNT[ABORT] %0d", what, data));
  u_apb.read(RegErrLast, data);
  if (!data[31] || data[3:0] != ErrAbort) tb_fail($sformatf("%s: ERR_LAST 0x%08h", what, data));
  u_apb.check(RegCtrl, 0, '1, {what, ": CTRL"});
  clear_irq(causes);
endtask

task automatic test_meet_abort_idle();
  logic [31:0] causes;
  bit seen;
  bringup(1'b1);
  u_apb.write(RegCtrl, 32'h1);
  wait_for_job_causes(2000, causes, seen);
  if (!seen) tb_fail("abort while idle: no job cause");
  wait_cycles(10);
  expect_abort_outcome("abort while idle");
  block_works("abort while idle");
  wait_cycles(500);
endtask

// ABORT walks across the swap of a verified patch. Wherever it lands, the swap
// completes and the abort is reported as failed job 0.
task automatic test_meet_abort_swap();
  phex_t image;
  bit ok;
  bit seen;
  logic [31:0] causes;
  logic [31:0] status;
  int swap_after = -1;
  bringup(1'b0);
  if (!PatchEnable) begin
    tb_fail("abort during a swap needs PatchEnable=1");
    return;
  end
  load_phex("wl_patch_whole", image, ok);
  if (!ok) return;

  // Cycles from the ACTIVATE write to the swap cause
  write_shadow(image);
  u_apb.write(RegIrqEnable, 32'd1 << IrqPatchSwapped);
  begin
    longint start = cycles;
    u_apb.write(PatchCtrl, 32'h1);
    wait_irq(20000, seen);
    swap_after = int'(cycles - start);
  end
  if (!seen) begin
    read_patch_status(status);
    u_apb.read(RegIrqStatus, causes);
    tb_fail($sformatf("abort during a swap: the patch did not swap, PATCH_STATUS 0x%03h IRQ_STATUS 0x%03h", status,
                      causes));
    return;
  end
  $display("[tb] meet_abort_swap: irq_o rose %0d cycles after the ACTIVATE write", swap_after);

  for (int d = swap_after - 12; d <= swap_after + 4; d++) begin
    string what = $sformatf("abort %0d cycles after ACTIVATE", d);
    longint start;
    fresh_block();
    u_apb.write(RegIrqEnable, 0);
    read_patch_status(status);
    write_shadow(image);
    start = cycles;
    u_apb.write(PatchCtrl, 32'h1);
    if (d > int'(cycles - start)) wait_cycles(d - int'(cycles - start));
    u_apb.write(RegCtrl, 32'h1);
    wait_cycles(3000);
    u_apb.read(RegIrqStatus, causes);
    if (!causes[IrqPatchVerified] || !causes[IrqPatchSwapped]) begin
      tb_fail($sformatf("%s: IRQ_STATUS 0x%03h without the swap", what, causes));
    end
    begin
      logic [31:0] now;
      read_patch_status(now);
      if (now[3:0] != PatchStateActive || now[8] == status[8] || !now[9] || now[10]) begin
        tb_fail($sformatf("%s: PATCH_STATUS 0x%03h, expected the new bank active with redirects on", what, now));
      end
    end
    u_apb.check(PatchActiveVersion, image[0], '1, {what, ": PATCH_ACTIVE_VERSION"});
    expect_abort_outcome(what);
    block_works(what);
  end
endtask

// ---------------------------------------------------------------------------
// Interrupts

// A W1C of JOB_DONE walks across the cycle in which command 6 sets it again. irq_o,
// registered from IRQ_STATUS, shows how long the bit was clear: a clear before the
// cause gives a dip as long as the gap, a clear in the cause's cycle gives no dip,
// and a later clear leaves the bit clear. So the run with no dip must sit between
// the one-cycle dip and the first run that ends clear.
task automatic test_meet_irq_clear();
  int dips[$];
  bit cleared[$];
  int rise = -1;
  int span;
  bit seen;
  logic [31:0] causes;
  bringup(1'b0);
  u_apb.write(RegIrqEnable, 32'd1 << IrqJobDone);

  // Cycles from the CMD write to irq_o
  begin
    longint start = cycles;
    u_apb.write(RegCmd, JobTrack);
    wait_irq(2000, seen);
    rise = int'(cycles - start);
  end
  if (!seen) begin
    tb_fail("irq clear: command 6 raised no interrupt");
    return;
  end
  span = rise + 40;

  for (int d = 2; d <= rise + 4; d++) begin
    int low = 0;
    bit last;
    longint start;
    u_apb.read(RegIrqStatus, causes);
    if (!causes[IrqJobDone]) begin
      u_apb.write(RegCmd, JobTrack);
      wait_irq(2000, seen);
    end
    wait_cycles(20);
    if (irq !== 1'b1) tb_fail("irq clear: irq_o low with JOB_DONE set and enabled");
    start = cycles;
    fork
      begin
        u_apb.write(RegCmd, JobTrack);
        if (d > int'(cycles - start)) wait_cycles(d - int'(cycles - start));
        u_apb.write(RegIrqStatus, 32'd1 << IrqJobDone);
      end
      begin
        for (int k = 0; k < span; k++) begin
          wait_cycles(1);
          if (irq !== 1'b1) low++;
          last = irq;
        end
      end
    join
    u_apb.read(RegIrqStatus, causes);
    if (causes[IrqJobDone] != last) begin
      tb_fail($sformatf("irq clear, write at %0d: irq_o %b, JOB_DONE %b", d, last, causes[IrqJobDone]));
    end
    cleared.push_back(!causes[IrqJobDone]);
    dips.push_back(causes[IrqJobDone] ? low : -1);
  end
  begin
    int first_clear;
    if (!single_switch(cleared, first_clear)) begin
      tb_fail("irq clear: the runs that end set and clear are not split at one cycle");
    end else begin
      $display("[tb] meet_irq_clear: %0d runs, first clear at %0d; dips before it: %0d %0d %0d", cleared.size(),
               first_clear + 2, first_clear >= 3 ? dips[first_clear-3] : -1,
               first_clear >= 2 ? dips[first_clear-2] : -1, dips[first_clear-1]);
      if (dips[first_clear-1] != 0) begin
        tb_fail($sformatf("irq clear: the last run that ends set dips for %0d cycles, %s", dips[first_clear-1],
                          "so a clear in the cause's cycle cleared it"));
      end
      for (int i = 0; i + 1 < first_clear; i++) begin
        if (dips[i] != dips[i+1] + 1) begin
          tb_fail($sformatf("irq clear: dip of %0d cycles followed by %0d", dips[i], dips[i+1]));
        end
      end
    end
  end
endtask

// One cause at a time: set, irq_o follows IRQ_ENABLE, cleared by write-1-to-clear
task automatic check_cause(int unsigned cause, string name);
  logic [31:0] causes;
  u_apb.read(RegIrqStatus, causes);
  if (!causes[cause]) begin
    tb_fail($sformatf("cause %s was not raised, IRQ_STATUS 0x%03h", name, causes));
    return;
  end
  u_apb.write(RegIrqEnable, IrqAllCauses & ~(32'd1 << cause));
  u_apb.write(RegIrqStatus, causes & ~(32'd1 << cause));
  wait_cycles(3);
  if (irq !== 1'b0) tb_fail($sformatf("%s: irq_o high with the cause disabled", name));
  u_apb.write(RegIrqEnable, 32'd1 << cause);
  wait_cycles(2);
  if (irq !== 1'b1) tb_fail($sformatf("%s: irq_o low with the cause set and enabled", name));
  u_apb.write(RegIrqStatus, 32'd1 << cause);
  u_apb.read(RegIrqStatus, causes);
  if (causes[cause]) tb_fail($sformatf("%s: still set after write-1-to-clear", name));
  wait_cycles(2);
  if (irq !== 1'b0) tb_fail($sformatf("%s: irq_o high after the cause was cleared", name));
  u_apb.write(RegIrqEnable, 0);
  u_apb.write(RegIrqStatus, IrqAllCauses);
  $display("[tb] irq_causes: %s raised and cleared", name);
endtask

task automatic wait_cause(int unsigned cause, longint bound, string name);
  logic [31:0] causes;
  bit seen;
  wait_irq_bits(32'd1 << cause, bound, causes, seen);
  if (!seen) tb_fail($sformatf("%s: not raised within %0d cycles", name, bound));
endtask

task automatic test_irq_causes();
  logic [31:0] causes;
  bit seen;
  ddr_timing_t t;
  bringup(1'b1);
  firmware_timing = timing;
  u_apb.write(RegIrqEnable, 0);

  // JOB_DONE and JOB_FAILED
  u_apb.write(RegCmd, JobTrack);
  wait_cause(IrqJobDone, 2000, "JOB_DONE");
  check_cause(IrqJobDone, "JOB_DONE");
  u_apb.write(RegCmd, UnknownJob);
  wait_cause(IrqJobFailed, 2000, "JOB_FAILED");
  check_cause(IrqJobFailed, "JOB_FAILED");

  // CAPTURE_ERR: a capture with no command outstanding. The capture is forced
  // from one falling edge to the next, so exactly one rising edge sees it
  // whatever the order of processes at that edge.
  @(negedge clk);
  force cap_valid = 1'b1;
  @(negedge clk);
  release cap_valid;
  wait_cycles(1);
  wait_cause(IrqCaptureErr, 2000, "CAPTURE_ERR");
  check_cause(IrqCaptureErr, "CAPTURE_ERR");

  // TRACK_SKIP: the controller withholds the tracking grant
  u_mc.ack_mode[1] = u_mc.AckWithhold;
  u_mc.grant_bound[1] = 64;
  u_apb.write(RegTrackInterval, 1000);
  u_apb.write(RegCtrl, 32'h2);
  u_apb.write(RegCmd, JobTrack);
  wait_cause(IrqTrackSkip, 5000, "TRACK_SKIP");
  u_apb.write(RegCtrl, 0);
  u_apb.write(RegCmd, JobTrack);
  wait_cycles(200);
  check_cause(IrqTrackSkip, "TRACK_SKIP");
  u_mc.ack_mode[1] = u_mc.AckDelay;

  // REF_OWED: leveling with a short tREFI and a low owed limit
  t = timing;
  t.t_refi = 400;
  program_timing(t);
  u_apb.write(RegRefOwedLimit, 2);
  u_apb.write(RegCmd, JobWl);
  wait_cause(IrqRefOwed, 100000, "REF_OWED");
  wait_for_job_causes(400000, causes, seen);
  wait_cycles(1000);
  check_cause(IrqRefOwed, "REF_OWED");
  program_timing(firmware_timing);
  u_apb.write(RegRefOwedLimit, 6);

  // CHECKER: a block timeout below the longest leveling block
  u_apb.write(RegCfcTimeout, 45);
  u_apb.write(RegRetryLimit, 0);
  u_apb.write(RegErrLimit, 8);
  u_apb.write(RegCmd, JobWl);
  wait_cause(IrqChecker, 100000, "CHECKER");
  wait_for_job_causes(100000, causes, seen);
  wait_cycles(1000);
  check_cause(IrqChecker, "CHECKER");
  u_apb.write(RegCfcTimeout, 256);
  u_apb.write(RegRetryLimit, 3);

  // DFI_ERR: a controller command inside the training window
  u_mc.violate_at = 100;
  u_apb.write(RegCmd, JobWl);
  wait_cause(IrqDfiErr, 100000, "DFI_ERR");
  wait_for_job_causes(400000, causes, seen);
  wait_cycles(1000);
  check_cause(IrqDfiErr, "DFI_ERR");

  // Patch causes
  if (PatchEnable) begin
    phex_t image;
    bit ok;
    load_phex("wl_patch_whole", image, ok);
    if (ok) begin
      image[3] ^= 32'h1;
      write_shadow(image);
      u_apb.write(PatchCtrl, 32'h1);
      wait_cause(IrqPatchRejected, 20000, "PATCH_REJECTED");
      check_cause(IrqPatchRejected, "PATCH_REJECTED");
      u_apb.write(PatchCtrl, 32'h2);
      image[3] ^= 32'h1;
      write_shadow(image);
      u_apb.write(PatchCtrl, 32'h1);
      wait_cause(IrqPatchVerified, 20000, "PATCH_VERIFIED");
      wait_cause(IrqPatchSwapped, 20000, "PATCH_SWAPPED");
      u_apb.read(RegIrqStatus, causes);
      u_apb.write(RegIrqStatus, causes & ~((32'd1 << IrqPatchVerified) | (32'd1 << IrqPatchSwapped)));
      check_cause(IrqPatchVerified, "PATCH_VERIFIED");
      u_apb.write(RegIrqStatus, 0);
    end
    // The swap cause was cleared with the others; raise it again with a second version
    if (ok) begin
      image[0] = image[0] + 1;
      image[3] = phex_crc(image);
      write_shadow(image);
      u_apb.write(PatchCtrl, 32'h1);
      wait_cause(IrqPatchSwapped, 20000, "PATCH_SWAPPED");
      check_cause(IrqPatchSwapped, "PATCH_SWAPPED");
    end
  end

  // FATAL last, because the sequencer stays halted: one capture error at ERR_LIMIT 1
  u_apb.write(RegErrLimit, 1);
  @(negedge clk);
  force cap_valid = 1'b1;
  @(negedge clk);
  release cap_valid;
  wait_cycles(1);
  wait_cause(IrqFatal, 5000, "FATAL");
  u_apb.read(RegStatus, causes);
  if (!causes[StatusHalted]) tb_fail($sformatf("STATUS 0x%08h not halted after FATAL", causes));
  check_cause(IrqFatal, "FATAL");
  wait_cycles(200);
endtask
