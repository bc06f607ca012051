// Write-leveling tests and the shared bring-up and end-of-job checks

localparam logic [31:0] IrqAllCauses = (32'd1 << NumIrqCauses) - 1;
localparam logic [31:0] IrqJobMask = (32'd1 << IrqJobDone) | (32'd1 << IrqJobFailed) |
                                     (32'd1 << IrqFatal);

int unsigned lane_mask_all = (1 << NumLanes) - 1;
int unsigned wl_bursts = 16;

// Resets, traffic, timing and PHY-port registers, interrupt enables and parameters
task automatic bringup(bit traffic);
  int unsigned latency;
  apply_resets();
  u_mc.traffic_enable = traffic;
  u_mc.traffic_percent = 30 + $urandom_range(0, 40);
  for (int k = 0; k < 3; k++) begin
    u_mc.ack_mode[k] = u_mc.AckDelay;
    u_mc.ack_delay[k] = 2 + $urandom_range(0, 40);
  end
  u_mc.grant_bound[0] = TrainingGrantBound;
  latency = $test$plusargs("MAX_LATENCY") ? 24 : 4 + $urandom_range(0, 20);
  program_timing(pick_timing(1'b1));
  program_phy_port($test$plusargs("MAX_SETTLE") ? 8 : 2 + $urandom_range(0, 6), $urandom_range(0, 3),
                   latency);
  u_apb.write(RegIrqEnable, IrqJobMask | (32'd1 << IrqChecker) | (32'd1 << IrqPatchFallback) |
                            (32'd1 << IrqCaptureErr) | (32'd1 << IrqDfiErr));
  program_params(lane_mask_all, wl_bursts, 0, NumTaps - 1);
  $display("[tb] bring-up: capture latency %0d, SETTLE %0d, CMD_PHASE %0d, traffic %0d%%", latency,
           settle, cmd_phase, traffic ? u_mc.traffic_percent : 0);
endtask

// Start a job and wait for its interrupt. With poll_pc, STATUS is read back to back
// meanwhile and every sequencer PC in the overlay is counted.
task automatic run_job(int unsigned job, longint bound, bit poll_pc, output int unsigned overlay_pcs,
                       output bit seen);
  logic [31:0] status;
  longint start;
  overlay_pcs = 0;
  u_apb.write(RegCmd, job);
  start = cycles;
  seen = 1'b0;
  if (poll_pc) begin
    while (cycles - start < bound) begin
      u_apb.read(RegStatus, status);
      if (status[31:20] >= 12'h800) overlay_pcs++;
      if (irq === 1'b1) begin
        seen = 1'b1;
        break;
      end
    end
  end else begin
    wait_irq(bound, seen);
  end
  if (!seen) tb_fail($sformatf("job %0d: no interrupt within %0d cycles", job, bound));
  else $display("[tb] job %0d: interrupt after %0d cycles", job, cycles - start);
endtask

// Status, interrupt-cause word and causes at the end of a job
task automatic check_job_end(int unsigned job, int unsigned state, int unsigned why);
  logic [31:0] status;
  logic [31:0] causes;
  logic [31:0] ucode_irq;
  logic [31:0] expected_causes;
  longint start;
  u_apb.read(RegStatus, status);
  // The release may still wait on its timings when DONE is visible, so firmware polls WIN_HELD
  start = cycles;
  while (status[StatusWinHeld] && cycles - start < 4000) u_apb.read(RegStatus, status);
  if (cycles != start) begin
    $display("[tb] STATUS.WIN_HELD cleared %0d cycles after the job-end interrupt was seen", cycles - start);
  end
  u_apb.read(RegIrqStatus, causes);
  u_apb.read(RegUcodeIrq, ucode_irq);
  if (status[15:0] != 16'((why << 12) | (state << 8) | job)) begin
    tb_fail($sformatf("STATUS[15:0] 0x%04h, expected job %0d state %0d reason %0d", status[15:0], job,
                      state, why));
  end
  if (status[StatusHalted]) tb_fail("sequencer halted");
  if (status[StatusWinHeld]) tb_fail("STATUS.WIN_HELD still set 4000 cycles after the job end");
  expected_causes = (state == StateDone) ? (32'd1 << IrqJobDone) : (32'd1 << IrqJobFailed);
  if ((causes & IrqJobMask) != expected_causes) begin
    tb_fail($sformatf("IRQ_STATUS 0x%03h, expected job causes 0x%03h", causes, expected_causes));
  end
  if (causes & ((1 << IrqChecker) | (1 << IrqCaptureErr) | (1 << IrqDfiErr) | (1 << IrqPatchFallback))) begin
    tb_fail($sformatf("IRQ_STATUS 0x%03h has an error cause", causes));
  end
  if (ucode_irq != ((state == StateDone) ? 1 : 2)) begin
    tb_fail($sformatf("UCODE_IRQ 0x%08h", ucode_irq));
  end
  clear_irq(causes);
  u_apb.read(RegIrqStatus, causes);
  if (causes & IrqJobMask) tb_fail($sformatf("IRQ_STATUS 0x%03h after write-1-to-clear", causes));
  wait_cycles(2);
  if (irq !== 1'b0 && (causes & IrqAllCauses) == 0) tb_fail("irq_o high with no cause set");
endtask

// Error counters and logs stay clear in a clean run
task automatic check_no_errors();
  logic [31:0] data;
  for (int c = 0; c < NumErrClasses; c++) begin
    u_apb.read(RegErrCount0 + 16'(4 * c), data);
    if (data != 0) tb_fail($sformatf("ERR_COUNT[%0d] = %0d", c, data));
  end
  u_apb.read(RegErrFirst, data);
  if (data[31]) tb_fail($sformatf("ERR_FIRST logged: class %0d PC 0x%03h", data[3:0], data[27:16]));
endtask

// Window counters against the controller model
task automatic check_windows();
  logic [31:0] count;
  logic [31:0] last;
  logic [31:0] longest;
  int unsigned windows = u_mc.windows[0] + u_mc.windows[1] + u_mc.windows[2];
  u_apb.read(RegWinCount, count);
  u_apb.read(RegWinLenLast, last);
  u_apb.read(RegWinLenMax, longest);
  if (count[15:0] != 16'(windows)) tb_fail($sformatf("WIN_COUNT %0d, controller saw %0d windows", count, windows));
  if (windows != 0) begin
    int diff = int'(last[15:0]) - int'(u_mc.win_len_last);
    if (diff != 0) begin
      if (diff >= -1 && diff <= 1) begin
        tb_note($sformatf("WIN_LEN_LAST %0d, controller measured %0d from the acknowledged cycle to the falling request",
                          last[15:0], u_mc.win_len_last));
      end else begin
        tb_fail($sformatf("WIN_LEN_LAST %0d, controller measured %0d", last[15:0], u_mc.win_len_last));
      end
    end
    if (int'(longest[15:0]) < int'(u_mc.win_len_max) - 1) begin
      tb_fail($sformatf("WIN_LEN_MAX %0d, controller measured %0d", longest[15:0], u_mc.win_len_max));
    end
  end
endtask

// Leveling results against the model's truth
task automatic check_wl_results(int unsigned lane_mask);
  logic [31:0] word;
  logic [31:0] reg_value;
  int truth;
  int tap;
  for (int l = 0; l < NumLanes; l++) begin
    read_result(ResWl + l, word);
    u_apb.read(RegWrDqs0 + 16'(4 * l), reg_value);
    truth = u_phy.true_wl_tap(l);
    tap = int'(word[5:0]);
    $display("[tb] lane %0d: result 0x%03h tap %0d, WR_DQS %0d, truth %0d", l, word[9:0], tap,
             reg_value[5:0], truth);
    if (!lane_mask[l]) continue;
    if (!word[9]) tb_fail($sformatf("lane %0d: no transition found", l));
    if (tap < truth - 1 || tap > truth + 1) begin
      tb_fail($sformatf("lane %0d: leveling tap %0d, true tap %0d", l, tap, truth));
    end
    if (reg_value[5:0] != word[5:0]) tb_fail($sformatf("lane %0d: WR_DQS %0d, result tap %0d", l, reg_value[5:0], tap));
    if (wr_dqs_dly[l] != word[5:0]) tb_fail($sformatf("lane %0d: port code %0d, result tap %0d", l, wr_dqs_dly[l], tap));
  end
endtask

// DRAM back in normal mode with the firmware's mode registers
task automatic check_dram_modes();
  for (int k = 0; k < 7; k++) begin
    if (u_phy.u_rank.mr_written[k] && u_phy.u_rank.mr[k] != mr_values[k]) begin
      tb_fail($sformatf("MR%0d = 0x%04h after the job, firmware value 0x%04h", k, u_phy.u_rank.mr[k],
                        mr_values[k]));
    end
  end
  if (u_phy.u_rank.wl_mode_o || u_phy.u_rank.mpr_mode_o || u_phy.u_rank.vref_train_o) begin
    tb_fail("DRAM left in a training mode");
  end
endtask

task automatic check_wl_run(int unsigned lane_mask);
  check_wl_results(lane_mask);
  check_dram_modes();
  check_no_errors();
  check_windows();
  if (u_mc.windows[0] == 0) tb_fail("no training window was granted");
  if (u_phy.pulses == 0) tb_fail("no leveling pulses");
  if (u_phy.captures != u_phy.pulses + u_phy.reads + u_phy.mpr_reads) begin
    tb_fail($sformatf("%0d captures for %0d pulses and reads", u_phy.captures,
                      u_phy.pulses + u_phy.reads + u_phy.mpr_reads));
  end
  $display("[tb] leveling: %0d pulses, %0d refreshes, longest gap between refreshes while owned %0d cycles",
           u_phy.pulses, u_phy.u_rank.refreshes, u_phy.u_rank.max_ref_gap_owned);
endtask

task automatic test_wl_basic();
  bit seen;
  int unsigned overlay_pcs;
  bringup(1'b1);
  tlm_expect_job(JobWl);
  run_job(JobWl, 400000, 1'b0, overlay_pcs, seen);
  if (seen) begin
    check_job_end(JobWl, StateDone, 0);
    check_wl_run(lane_mask_all);
    tlm_check();
  end
  // Traffic keeps running after the window
  wait_cycles(2000);
endtask

// Grant corner cases of the training window
task automatic test_wl_grant(string variant);
  bit seen;
  int unsigned overlay_pcs;
  bringup(1'b1);
  case (variant)
    "withhold": u_mc.ack_mode[0] = u_mc.AckWithhold;
    "last_cycle": u_mc.ack_mode[0] = u_mc.AckLastCycle;
    default: u_mc.ack_mode[0] = u_mc.AckAtBound;
  endcase
  tlm_expect_job(JobWl);
  run_job(JobWl, 400000, 1'b0, overlay_pcs, seen);
  if (!seen) return;
  if (variant == "last_cycle") begin
    check_job_end(JobWl, StateDone, 0);
    check_wl_run(lane_mask_all);
  end else begin
    check_job_end(JobWl, StateFailed, WhyNoGrant);
    if (u_mc.withdrawn[0] != 1 || u_mc.windows[0] != 0) begin
      tb_fail($sformatf("%0d withdrawn requests and %0d windows, expected 1 and 0", u_mc.withdrawn[0],
                        u_mc.windows[0]));
    end
    if (u_phy.pulses != 0) tb_fail("leveling pulses without a window");
    check_no_errors();
    check_windows();
  end
  tlm_check();
  wait_cycles(1000);
endtask

// Leveling with the refresh-owed path: a short tREFI and a low owed limit force the
// routine out of leveling mode to pay refreshes back, and back in again
task automatic test_wl_refresh();
  bit seen;
  int unsigned overlay_pcs;
  ddr_timing_t t;
  bringup(1'b1);
  t = timing;
  t.t_refi = 400;
  program_timing(t);
  u_apb.write(RegRefOwedLimit, 2);
  tlm_expect_job(JobWl);
  run_job(JobWl, 800000, 1'b0, overlay_pcs, seen);
  if (seen) begin
    check_job_end(JobWl, StateDone, 0);
    check_wl_run(lane_mask_all);
    tlm_check();
  end
  wait_cycles(2000);
endtask
