// Each reset alone in mid-traffic, and an APB access in the first cycle after it

typedef struct packed {
  code_t [NumBits-1:0]  rd_dq;
  code_t [NumBits-1:0]  wr_dq;
  code_t [NumLanes-1:0] wr_dqs;
  code_t [NumLanes-1:0] rd_gate;
  code_t [NumLanes-1:0] rd_vref;
} codes_t;

typedef enum int {
  ResetBlock,
  ResetPhy,
  ResetBoth
} reset_kind_e;

typedef enum int {
  DuringTraffic,
  DuringTraining,
  DuringTracking,
  DuringPatchLoad
} reset_during_e;

// Configuration that firmware programs again after a reset
ddr_timing_t firmware_timing;
bit          flush_captures = 1'b0;
bit          trace_resets = $test$plusargs("RESET_TRACE");

function automatic codes_t port_codes();
  codes_t codes;
  codes.rd_dq = rd_dq_dly;
  codes.wr_dq = wr_dq_dly;
  codes.wr_dqs = wr_dqs_dly;
  codes.rd_gate = rd_gate_dly;
  codes.rd_vref = rd_vref;
  return codes;
endfunction

function automatic string reset_name(reset_kind_e kind);
  case (kind)
    ResetBlock: return "block reset";
    ResetPhy: return "PHY reset";
    default: return "both resets";
  endcase
endfunction

function automatic string during_name(reset_during_e during);
  case (during)
    DuringTraffic: return "controller traffic";
    DuringTraining: return "training window";
    DuringTracking: return "tracking window";
    default: return "patch load";
  endcase
endfunction

// Edges from the release to the first cycle out of reset
function automatic int unsigned release_edges(reset_kind_e kind);
  return (kind == ResetBlock) ? 4 : 6;
endfunction

// The PHY model drops the captures of bursts issued before a reset. A reset restores
// or clears the codes whatever is outstanding, and the block takes no capture in reset.
always @(negedge clk) if (flush_captures) u_phy.pending.delete();

// First access after a reset ends: it starts at the edge the block leaves reset and
// must complete without wait states. A write goes first in half the cases.
task automatic first_access(string which, bit write_first);
  logic [31:0] data;
  logic [31:0] value = 32'hA5A5_0000 | 32'($urandom_range(0, 16'hFFFF));
  if (write_first) begin
    u_apb.write(RegParam0, value);
    if (u_apb.last_waits != 0) tb_fail($sformatf("%s: first access took %0d wait states", which, u_apb.last_waits));
    u_apb.check(RegParam0, value, '1, {which, ": PARAM[0] written in the first cycle"});
  end else begin
    u_apb.read(RegId, data);
    if (data != 32'h4350_5453) tb_fail($sformatf("%s: first read of ID returned 0x%08h", which, data));
    if (u_apb.last_waits != 0) tb_fail($sformatf("%s: first access took %0d wait states", which, u_apb.last_waits));
    u_apb.write(RegParam0, value);
    if (u_apb.last_waits != 0) tb_fail($sformatf("%s: second access took %0d wait states", which, u_apb.last_waits));
    u_apb.check(RegParam0, value, '1, {which, ": PARAM[0] after reset"});
  end
endtask

task automatic check_codes_equal(codes_t expected, string which);
  codes_t now = port_codes();
  logic [31:0] data;
  if (now != expected) tb_fail($sformatf("%s: PHY codes at the port differ from the expected ones", which));
  for (int l = 0; l < NumLanes; l++) begin
    u_apb.read(RegWrDqs0 + 16'(4 * l), data);
    if (data[5:0] != expected.wr_dqs[l]) begin
      tb_fail($sformatf("%s: WR_DQS[%0d] reads %0d, expected %0d", which, l, data[5:0], expected.wr_dqs[l]));
    end
    u_apb.read(RegRdGate0 + 16'(4 * l), data);
    if (data[5:0] != expected.rd_gate[l]) begin
      tb_fail($sformatf("%s: RD_GATE[%0d] reads %0d, expected %0d", which, l, data[5:0], expected.rd_gate[l]));
    end
  end
endtask

// Registers back at their reset values
task automatic check_after_reset(string which);
  logic [31:0] data;
  u_apb.check(RegRetryLimit, 3, '1, {which, ": RETRY_LIMIT"});
  u_apb.check(RegCtrl, 0, '1, {which, ": CTRL"});
  u_apb.check(RegCmd, 0, '1, {which, ": CMD"});
  u_apb.check(RegIrqStatus, 0, '1, {which, ": IRQ_STATUS"});
  u_apb.check(RegIrqEnable, 0, '1, {which, ": IRQ_ENABLE"});
  u_apb.check(RegTRefi, 3120, '1, {which, ": T_REFI"});
  u_apb.check(RegSettle, 4, '1, {which, ": SETTLE"});
  u_apb.check(RegWinCount, 0, '1, {which, ": WIN_COUNT"});
  u_apb.check(RegTrackInterval, 5000, '1, {which, ": TRACK_INTERVAL"});
  u_apb.check(RegErrFirst, 0, '1, {which, ": ERR_FIRST"});
  u_apb.check(RegErrCount0 + 16'(4 * ErrCapture), 0, '1, {which, ": ERR_COUNT[CAPTURE]"});
  u_apb.read(RegStatus, data);
  if (data[StatusHalted] || data[StatusWinHeld] || data[18:17] != 2'd3) begin
    tb_fail($sformatf("%s: STATUS 0x%08h, expected no window and not halted", which, data));
  end
  if (PatchEnable) begin
    u_apb.check(PatchStatus, 0, '1, {which, ": PATCH_STATUS"});
    u_apb.check(PatchCtrl, 32'h4, '1, {which, ": PATCH_CTRL"});
    u_apb.check(PatchVersion, 0, '1, {which, ": PATCH_VERSION"});
    u_apb.check(PatchWords, 0, '1, {which, ": PATCH_WORDS"});
    u_apb.check(PatchCrc, 0, '1, {which, ": PATCH_CRC"});
    u_apb.check(PatchActiveVersion, 0, '1, {which, ": PATCH_ACTIVE_VERSION"});
  end
endtask

// Program what bring-up programmed, with the same values
task automatic restore_config();
  u_mc.aggressive_release = 1'b1;
  program_timing(firmware_timing);
  program_phy_port(settle, cmd_phase, u_phy.capture_latency);
  u_apb.write(RegIrqEnable, IrqJobMask | (32'd1 << IrqChecker) | (32'd1 << IrqPatchFallback) |
                            (32'd1 << IrqCaptureErr) | (32'd1 << IrqDfiErr));
  program_params(lane_mask_all, wl_bursts, 0, NumTaps - 1);
endtask

// Command 6 runs to its end, so the sequencer is back at its idle loop
task automatic block_works(string which);
  logic [31:0] causes;
  bit seen;
  u_apb.write(RegIrqEnable, IrqJobMask);
  u_apb.write(RegCtrl, 0);
  u_apb.write(RegCmd, JobTrack);
  wait_irq(2000, seen);
  if (!seen) tb_fail($sformatf("%s: no interrupt for command 6 after the reset", which));
  u_apb.read(RegIrqStatus, causes);
  if (causes != (32'd1 << IrqJobDone)) tb_fail($sformatf("%s: IRQ_STATUS 0x%03h after command 6", which, causes));
  clear_irq(causes);
endtask

task automatic train_wl(string which);
  bit seen;
  int unsigned overlay_pcs;
  run_job(JobWl, 400000, 1'b0, overlay_pcs, seen);
  if (seen) check_job_end(JobWl, StateDone, 0);
  else tb_fail($sformatf("%s: leveling did not end", which));
endtask

// Wait for a tracking window with its probe running. saved gets the codes at the
// request, which are the committed ones because the previous window committed.
task automatic reach_tracking_pass(output codes_t saved, output bit reached);
  longint start = cycles;
  bit seen;
  int unsigned reads_before;
  logic req_before = 1'b1;
  reached = 1'b0;
  u_mc.ack_mode[1] = u_mc.AckDelay;
  u_mc.ack_delay[1] = 4;
  u_mc.grant_bound[1] = 64;
  u_apb.write(RegTrackInterval, 1500);
  u_apb.write(RegCtrl, 32'h2);
  u_apb.write(RegCmd, JobTrack);
  wait_irq(2000, seen);
  if (!seen) begin
    tb_fail("no interrupt for command 6 before tracking");
    return;
  end
  clear_irq(32'd1 << IrqJobDone);
  while (cycles - start < 40000 && !reached) begin
    wait_cycles(1);
    if (phymstr_req === 1'b1 && phymstr_type == 2'd0 && req_before === 1'b0) begin
      saved = port_codes();
      reads_before = u_phy.mpr_reads;
      while (phymstr_req === 1'b1 && u_phy.mpr_reads < reads_before + 2) wait_cycles(1);
      reached = (phymstr_req === 1'b1 && block_owns);
    end
    req_before = phymstr_req;
  end
  if (!reached) tb_fail("no tracking window with its probe running within 40,000 cycles");
endtask

// Patch load stopped halfway through the image
task automatic half_patch_load(output bit started);
  phex_t image;
  bit ok;
  started = 1'b0;
  load_phex("wl_patch_whole", image, ok);
  if (!ok) return;
  for (int k = 0; k < phex_words(image) / 2; k++) begin
    u_apb.write(PatchImage0 + 16'(4 * k), image[PhexImageBase+k]);
  end
  u_apb.write(PatchVersion, image[0]);
  u_apb.write(PatchWords, image[2]);
  started = 1'b1;
endtask

task automatic full_patch_load(string which);
  phex_t image;
  bit ok;
  logic [31:0] status;
  load_phex("wl_patch_whole", image, ok);
  if (!ok) return;
  read_patch_status(status);
  write_shadow(image);
  enable_redirects();
  activate_expect(1'b1, 0, which);
  wait_swap(which, image[0], status[8]);
endtask

// A controller that sees the bus come back in a training mode reinitializes the
// DRAM. The rank model's mode registers are set back directly to stand for that.
task automatic reinit_dram();
  u_phy.u_rank.mr[1] = mr_values[1];
  u_phy.u_rank.mr[3] = mr_values[3];
  u_phy.u_rank.mr[6] = mr_values[6];
endtask

task automatic reset_case(reset_kind_e kind, reset_during_e during);
  string       which = $sformatf("%s during %s", reset_name(kind), during_name(during));
  codes_t      committed;
  codes_t      expected;
  bit          reached = 1'b1;
  bit          in_window;
  bit          reinitialized = 1'b0;
  int unsigned hold = 30 + $urandom_range(0, 10);
  int unsigned commands_before;
  int unsigned commands_in_reset;
  bit          write_first = $urandom_range(0, 1);
  bit          block_resets = (kind != ResetPhy);
  bit          phy_resets = (kind != ResetBlock);

  // Bring the block to the situation
  committed = port_codes();
  case (during)
    DuringTraining: begin
      int unsigned pulses_before = u_phy.pulses;
      longint start = cycles;
      u_apb.write(RegCmd, JobWl);
      while (u_phy.pulses < pulses_before + 100 && cycles - start < 20000) wait_cycles(1);
      reached = (block_owns === 1'b1);
    end
    DuringTracking: reach_tracking_pass(committed, reached);
    DuringPatchLoad: half_patch_load(reached);
    default: wait_cycles($urandom_range(50, 150));
  endcase
  if (!reached) begin
    tb_fail($sformatf("%s: the situation was not reached", which));
    return;
  end
  in_window = (block_owns === 1'b1);
  if (in_window) u_mc.aggressive_release = 1'b0;
  $display("[tb] %s: asserted at cycle %0d, %0s, held %0d cycles", which, cycles,
           in_window ? "inside a granted window" : "outside any window", hold);

  // Assert between edges
  #(ClockPeriod * (0.1 + 0.8 * $urandom_range(0, 100) / 100.0));
  commands_before = u_mc.mc_commands;
  flush_captures = 1'b1;
  u_phy.pending.delete();
  if (trace_resets) $display("[tb] %s: asserted at %0t", which, $time);
  if (block_resets) rst_n = 1'b0;
  if (phy_resets) phy_rst_n = 1'b0;
  expected = phy_resets ? codes_t'('0) : committed;
  if (phy_resets) begin
    #(ClockPeriod * 0.05);
    if (port_codes() != '0) tb_fail($sformatf("%s: codes not zero at once", which));
  end

  // Isolation after two edges, restore after the third, reset of the rest after the fourth
  for (int k = 1; k <= hold; k++) begin
    wait_cycles(1);
    // Sample after the edge's updates
    #0.1ns;
    if (trace_resets) begin
      $display("[tb] %s: edge %0d after the assertion at %0t: req %b pready %b codes %s expected", which, k,
               $time, phymstr_req, pready, port_codes() == expected ? "==" : "!=");
    end
    if (k >= 3 && port_codes() != expected) begin
      tb_fail($sformatf("%s: codes at the port differ from the %s ones %0d cycles into the reset", which,
                        phy_resets ? "zero" : "committed", k));
    end
    if (k >= 4) begin
      if (pready !== 1'b0) tb_fail($sformatf("%s: pready high in reset", which));
      if (phymstr_req !== 1'b0 || phyupd_req !== 1'b0) tb_fail($sformatf("%s: a window request high in reset", which));
      if (irq !== 1'b0) tb_fail($sformatf("%s: irq_o high in reset", which));
      if (phy_cmd !== mc_cmd) tb_fail($sformatf("%s: commands not passed through in reset", which));
    end
    if (in_window && !reinitialized && phymstr_req === 1'b0) begin
      reinit_dram();
      reinitialized = 1'b1;
    end
    // Transfers offered to the ports in reset are not taken
    if (k == hold / 2) begin
      force cap_valid = 1'b1;
      force phymstr_ack = 1'b1;
      force phyupd_ack = 1'b1;
    end
    if (k == hold / 2 + 2) begin
      release cap_valid;
      release phymstr_ack;
      release phyupd_ack;
    end
  end

  // Release between edges, then the first access in the first cycle out of reset
  #(ClockPeriod * (0.1 + 0.8 * $urandom_range(0, 100) / 100.0));
  if (block_resets) rst_n = 1'b1;
  if (phy_resets) phy_rst_n = 1'b1;
  for (int k = 1; k <= int'(release_edges(kind)); k++) begin
    wait_cycles(1);
    if (k < int'(release_edges(kind)) && port_codes() != expected) begin
      tb_fail($sformatf("%s: codes changed %0d cycles after the release", which, k));
    end
  end
  first_access(which, write_first);
  flush_captures = 1'b0;

  // Outcome. The controller may sit out a tRFC of its own across the reset, so its
  // commands are counted until a while after the release.
  wait_cycles(300);
  commands_in_reset = u_mc.mc_commands - commands_before;
  $display("[tb] %s: controller issued %0d commands from the assertion to 300 cycles after the release", which,
           commands_in_reset);
  if (commands_in_reset == 0 && u_mc.traffic_enable) tb_fail($sformatf("%s: controller traffic stopped", which));
  check_codes_equal(expected, which);
  check_after_reset(which);
  restore_config();
  block_works(which);
  check_codes_equal(expected, {which, ", after command 6"});
  if (during == DuringPatchLoad) full_patch_load(which);
  wait_cycles(200);
endtask

// +RESET_KIND=block, phy or both runs that reset alone, every situation; the default
// runs them all
task automatic test_reset_each();
  reset_during_e cases[$] = '{DuringTraffic, DuringTraining, DuringTracking, DuringPatchLoad};
  string kinds = "all";
  logic [31:0] data;
  void'($value$plusargs("RESET_KIND=%s", kinds));
  bringup(1'b1);
  firmware_timing = timing;
  train_wl("first training");
  wait_cycles(400);

  if (kinds inside {"all", "block"}) begin
    foreach (cases[i]) begin
      if (cases[i] == DuringPatchLoad && !PatchEnable) begin
        $display("[tb] skipped: block reset during a patch load, this build has no patch manager");
        continue;
      end
      reset_case(ResetBlock, cases[i]);
    end
  end

  if (kinds inside {"all", "phy"}) begin
    foreach (cases[i]) begin
      if (cases[i] == DuringPatchLoad && !PatchEnable) begin
        $display("[tb] skipped: PHY reset during a patch load, this build has no patch manager");
        continue;
      end
      // Train again so that the codes the PHY reset clears are not already zero
      if (port_codes() == '0) train_wl("training before a PHY reset");
      reset_case(ResetPhy, cases[i]);
    end
  end

  if (kinds inside {"all", "both"}) begin
    train_wl("training before both resets");
    reset_case(ResetBoth, DuringTraining);
    u_apb.read(RegStatus, data);
    if (data[StatusHalted]) tb_fail("sequencer halted after both resets");
  end

  train_wl("training after every reset");
  check_dram_modes();
  wait_cycles(500);
endtask
