// Register map: reset values, access types and PSLVERR cases

typedef struct {
  logic [15:0] addr;
  string       name;
  logic [31:0] reset;
  logic [31:0] mask;
  bit          writable;
} reg_desc_t;

function automatic void add_reg(ref reg_desc_t regs[$], input logic [15:0] addr, input string name,
                                input logic [31:0] reset, input logic [31:0] mask, input bit writable);
  reg_desc_t desc;
  desc.addr = addr;
  desc.name = name;
  desc.reset = reset;
  desc.mask = mask;
  desc.writable = writable;
  regs.push_back(desc);
endfunction

// Registers whose writes have no side effect worth avoiding in a map test
function automatic void build_reg_table(ref reg_desc_t regs[$]);
  logic [31:0] hwcfg;
  hwcfg = 32'h0000_0100 | (32'(PatchEnable) << 16) | (32'(EccEnable) << 17) | (32'(NumLanes) << 18);
  add_reg(regs, RegId, "ID", 32'h4350_5453, '1, 0);
  add_reg(regs, RegHwcfg, "HWCFG", hwcfg, '1, 0);
  add_reg(regs, RegIrqEnable, "IRQ_ENABLE", 0, 32'hFFF, 1);
  add_reg(regs, RegUcodeIrq, "UCODE_IRQ", 0, '1, 0);
  add_reg(regs, RegRetryLimit, "RETRY_LIMIT", 3, 32'hFF, 1);
  add_reg(regs, RegErrLimit, "ERR_LIMIT", 4, 32'hFF, 1);
  add_reg(regs, RegWaitLimit, "WAIT_LIMIT", 262144, 32'hFF_FFFF, 1);
  add_reg(regs, RegTrackInterval, "TRACK_INTERVAL", 5000, 32'hFF_FFFF, 1);
  add_reg(regs, RegTrackGrantBound, "TRACK_GRANT_BOUND", 64, 32'hFFFF, 1);
  add_reg(regs, RegTrackProbeBursts, "TRACK_PROBE_BURSTS", 4, 32'hFF, 1);
  add_reg(regs, RegTrackHysteresis, "TRACK_HYSTERESIS", 2, 32'hF, 1);
  add_reg(regs, RegTrackSkipCount, "TRACK_SKIP_COUNT", 0, '1, 0);
  add_reg(regs, RegWinCount, "WIN_COUNT", 0, '1, 0);
  add_reg(regs, RegWinLenMax, "WIN_LEN_MAX", 0, '1, 0);
  add_reg(regs, RegWinLenLast, "WIN_LEN_LAST", 0, '1, 0);
  add_reg(regs, RegTRcd, "T_RCD", 6, 32'hFF, 1);
  add_reg(regs, RegTRp, "T_RP", 6, 32'hFF, 1);
  add_reg(regs, RegTRas, "T_RAS", 13, 32'hFF, 1);
  add_reg(regs, RegTRfc, "T_RFC", 140, 32'h3FF, 1);
  add_reg(regs, RegTRefi, "T_REFI", 3120, 32'hFFFF, 1);
  add_reg(regs, RegTCcdS, "T_CCD_S", 1, 32'hF, 1);
  add_reg(regs, RegTCcdL, "T_CCD_L", 2, 32'hF, 1);
  add_reg(regs, RegTWtrS, "T_WTR_S", 1, 32'h3F, 1);
  add_reg(regs, RegTWtrL, "T_WTR_L", 3, 32'h3F, 1);
  add_reg(regs, RegTRtw, "T_RTW", 4, 32'h3F, 1);
  add_reg(regs, RegTRtp, "T_RTP", 3, 32'h3F, 1);
  add_reg(regs, RegTWr, "T_WR", 6, 32'h3F, 1);
  add_reg(regs, RegTMod, "T_MOD", 6, 32'h3F, 1);
  add_reg(regs, RegTMrd, "T_MRD", 2, 32'h3F, 1);
  add_reg(regs, RegTWlmrd, "T_WLMRD", 10, 32'h3F, 1);
  add_reg(regs, RegTWlo, "T_WLO", 3, 32'h3F, 1);
  add_reg(regs, RegSettle, "SETTLE", 4, 32'hF, 1);
  add_reg(regs, RegCmdPhase, "CMD_PHASE", 0, 32'h3, 1);
  add_reg(regs, RegRefOwedLimit, "REF_OWED_LIMIT", 6, 32'hF, 1);
  add_reg(regs, RegCaptureTimeout, "CAPTURE_TIMEOUT", 32, 32'hFF, 1);
  add_reg(regs, RegTrainRow, "TRAIN_ROW", 0, 32'h1_FFFF, 1);
  add_reg(regs, RegTrainBank, "TRAIN_BANK", 0, 32'hF, 1);
  for (int i = 0; i < 16; i++) begin
    add_reg(regs, RegParam0 + 16'(4 * i), $sformatf("PARAM[%0d]", i), 0, '1, 1);
  end
  for (int c = 0; c < NumErrClasses; c++) begin
    add_reg(regs, RegErrCount0 + 16'(4 * c), $sformatf("ERR_COUNT[%0d]", c), 0, '1, 0);
  end
  add_reg(regs, RegErrFirst, "ERR_FIRST", 0, '1, 0);
  add_reg(regs, RegErrLast, "ERR_LAST", 0, '1, 0);
  for (int b = 0; b < NumBits; b++) begin
    add_reg(regs, RegRdDq0 + 16'(4 * b), $sformatf("RD_DQ[%0d]", b), 0, '1, 0);
    add_reg(regs, RegWrDq0 + 16'(4 * b), $sformatf("WR_DQ[%0d]", b), 0, '1, 0);
  end
  for (int l = 0; l < NumLanes; l++) begin
    add_reg(regs, RegWrDqs0 + 16'(4 * l), $sformatf("WR_DQS[%0d]", l), 0, '1, 0);
    add_reg(regs, RegRdGate0 + 16'(4 * l), $sformatf("RD_GATE[%0d]", l), 0, '1, 0);
    add_reg(regs, RegRdVref0 + 16'(4 * l), $sformatf("RD_VREF[%0d]", l), 0, '1, 0);
  end
endfunction

task automatic check_reset_values(ref reg_desc_t regs[$]);
  foreach (regs[i]) u_apb.check(regs[i].addr, regs[i].reset, '1, regs[i].name);
  u_apb.check(RegCtrl, 0, '1, "CTRL");
  u_apb.check(RegCmd, 0, '1, "CMD");
  u_apb.check(RegIrqStatus, 0, '1, "IRQ_STATUS");
  u_apb.check(RegStatus, 0, (32'd1 << StatusHalted) | (32'd1 << StatusWinHeld), "STATUS");
endtask

task automatic check_access_types(ref reg_desc_t regs[$]);
  logic [31:0] pattern;
  foreach (regs[i]) begin
    pattern = $urandom;
    if (regs[i].writable) begin
      u_apb.write(regs[i].addr, pattern);
      u_apb.check(regs[i].addr, pattern & regs[i].mask, '1, regs[i].name);
      u_apb.write(regs[i].addr, ~pattern);
      u_apb.check(regs[i].addr, ~pattern & regs[i].mask, '1, regs[i].name);
      u_apb.write(regs[i].addr, regs[i].reset);
      u_apb.check(regs[i].addr, regs[i].reset, '1, regs[i].name);
    end else begin
      u_apb.write(regs[i].addr, pattern, 1'b1);
      u_apb.check(regs[i].addr, regs[i].reset, '1, {regs[i].name, " after a refused write"});
    end
  end
  // STATUS is read-only
  u_apb.write(RegStatus, '1, 1'b1);
  // TRACK_ENABLE reads back, ABORT reads 0
  u_apb.write(RegCtrl, 32'h2);
  u_apb.check(RegCtrl, 32'h2, '1, "CTRL.TRACK_ENABLE");
  u_apb.write(RegCtrl, 32'h0);
  u_apb.check(RegCtrl, 32'h0, '1, "CTRL");
endtask

task automatic check_errors_and_holes();
  logic [31:0] data;
  bit err;
  bit timed_out;
  logic [15:0] holes[$];

  // Unaligned accesses change nothing
  for (int offset = 1; offset < 4; offset++) begin
    u_apb.read(RegRetryLimit + 16'(offset), data, 1'b1);
    u_apb.write(RegRetryLimit + 16'(offset), 32'h55, 1'b1);
  end
  u_apb.check(RegRetryLimit, 3, '1, "RETRY_LIMIT after unaligned writes");

  // Writes with a strobe bit clear change nothing
  for (int k = 0; k < 5; k++) begin
    logic [3:0] strobes[5] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'hB};
    u_apb.access(1'b1, RegErrLimit, 32'hA5, strobes[k], data, err, timed_out);
    if (timed_out || !err) tb_fail($sformatf("write with strobes %b: PSLVERR %0d", strobes[k], err));
  end
  u_apb.check(RegErrLimit, 4, '1, "ERR_LIMIT after partial-strobe writes");

  // Addresses that hold no register
  holes = '{16'h050, 16'h07C, 16'h0D8, 16'h0FC, 16'h140, 16'h1FC, 16'h248, 16'h3FC,
            16'h5A0, 16'h0FFC, 16'h2400, 16'h8000, 16'hFFFC};
  if (!EccEnable) begin
    holes.push_back(RegRdDq0 + 16'(4 * 32));
    holes.push_back(RegRdDq0 + 16'(4 * 39));
    holes.push_back(RegWrDq0 + 16'(4 * 32));
    holes.push_back(RegWrDqs0 + 16'(4 * 4));
    holes.push_back(RegRdGate0 + 16'(4 * 4));
    holes.push_back(RegRdVref0 + 16'(4 * 4));
  end else begin
    holes.push_back(RegWrDqs0 + 16'(4 * 5));
    holes.push_back(RegRdVref0 + 16'(4 * 5));
  end
  if (PatchEnable) begin
    holes.push_back(16'h1020);
    holes.push_back(16'h10FC);
    holes.push_back(16'h1180);
    holes.push_back(16'h17FC);
  end
  foreach (holes[i]) begin
    u_apb.read(holes[i], data, 1'b1);
    u_apb.write(holes[i], $urandom, 1'b1);
  end

  // Result window: readable, never writable
  // The result RAM has no reset, so its words may read unknown until written
  u_apb.allow_unknown = 1'b1;
  for (int k = 0; k < 4; k++) begin
    logic [15:0] addr = RegResultBase + 16'(4 * $urandom_range(0, 255));
    u_apb.read(addr, data);
    u_apb.write(addr, $urandom, 1'b1);
  end
  u_apb.read(16'h23FC, data);
  u_apb.allow_unknown = 1'b0;

  // Patch window without the patch manager: reads zero, writes refused
  if (!PatchEnable) begin
    logic [15:0] patch_addrs[5] = '{PatchCtrl, PatchStatus, PatchVersion, PatchCamLo0, PatchImage0};
    foreach (patch_addrs[i]) begin
      u_apb.check(patch_addrs[i], 0, '1, "patch window in a build without the patch manager");
      u_apb.write(patch_addrs[i], $urandom, 1'b1);
    end
  end
endtask

task automatic check_patch_regs();
  logic [31:0] data;
  if (!PatchEnable) return;
  u_apb.read(PatchStatus, data);
  if (data[3:0] != PatchStateIdle || data[7:4] != 0 || data[10] || data[11]) begin
    tb_fail($sformatf("PATCH_STATUS after reset 0x%03h", data));
  end
  u_apb.check(PatchActiveVersion, 0, '1, "PATCH_ACTIVE_VERSION");
  u_apb.check(PatchStatus, 0, '1, "PATCH_STATUS");
  u_apb.check(PatchCtrl, 32'h4, '1, "PATCH_CTRL");
  u_apb.check(PatchVersion, 0, '1, "PATCH_VERSION");
  u_apb.check(PatchWords, 0, '1, "PATCH_WORDS");
  u_apb.check(PatchCrcSeen, 0, '1, "PATCH_CRC_SEEN");
  u_apb.write(PatchStatus, '1, 1'b1);
  u_apb.write(PatchActiveVersion, '1, 1'b1);
  u_apb.write(PatchCrcSeen, '1, 1'b1);
  u_apb.write(PatchVersion, 32'h1234_5678);
  u_apb.check(PatchVersion, 32'h1234_5678, '1, "PATCH_VERSION");
  u_apb.write(PatchRomId, 32'h9ABC_DEF0);
  u_apb.check(PatchRomId, 32'h9ABC_DEF0, '1, "PATCH_ROM_ID");
  u_apb.write(PatchWords, 32'd300);
  u_apb.check(PatchWords, 32'd300, '1, "PATCH_WORDS");
  u_apb.write(PatchCrc, 32'hCAFE_F00D);
  u_apb.check(PatchCrc, 32'hCAFE_F00D, '1, "PATCH_CRC");
  for (int i = 0; i < CamEntries; i += 5) begin
    u_apb.write(PatchCamLo0 + 16'(8 * i), 32'h001F_FFFF);
    u_apb.check(PatchCamLo0 + 16'(8 * i), 32'h001F_FFFF, '1, "CAM_LO");
    u_apb.write(PatchCamHi0 + 16'(8 * i), 32'h00FF_FFFF);
    u_apb.check(PatchCamHi0 + 16'(8 * i), 32'h00FF_FFFF, '1, "CAM_HI");
    u_apb.write(PatchCamLo0 + 16'(8 * i), 0);
    u_apb.write(PatchCamHi0 + 16'(8 * i), 0);
  end
  for (int k = 0; k < 512; k += 73) begin
    logic [31:0] word = $urandom;
    u_apb.write(PatchImage0 + 16'(4 * k), word);
    u_apb.check(PatchImage0 + 16'(4 * k), word, '1, "IMAGE");
  end
endtask

// Sticky causes, enables and write-1-to-clear. The source is command 6, which runs
// without a window and ends as done.
task automatic check_interrupts();
  logic [31:0] causes;
  u_apb.write(RegIrqEnable, 0);
  u_apb.write(RegCmd, JobTrack);
  wait_cycles(400);
  u_apb.read(RegIrqStatus, causes);
  if (!causes[IrqJobDone]) tb_fail($sformatf("IRQ_STATUS 0x%03h after command 6", causes));
  if (irq !== 1'b0) tb_fail("irq_o high with every cause disabled");
  u_apb.write(RegIrqEnable, 32'd1 << IrqJobDone);
  wait_cycles(2);
  if (irq !== 1'b1) tb_fail("irq_o low with an enabled cause set");
  u_apb.write(RegIrqStatus, 0);
  u_apb.check(RegIrqStatus, causes, '1, "IRQ_STATUS after writing 0");
  u_apb.write(RegIrqStatus, 32'd1 << IrqJobDone);
  u_apb.check(RegIrqStatus, causes & ~(32'd1 << IrqJobDone), '1, "IRQ_STATUS after write-1-to-clear");
  wait_cycles(2);
  if (irq !== 1'b0) tb_fail("irq_o high after the cause was cleared");
  u_apb.check(RegUcodeIrq, 1, '1, "UCODE_IRQ after command 6");
  u_apb.check(RegStatus, (StateDone << 8) | JobTrack, 32'hFFFF, "STATUS after command 6");
  u_apb.write(RegIrqEnable, 0);
endtask

task automatic test_apb_map();
  reg_desc_t regs[$];
  apply_resets();
  build_reg_table(regs);
  check_reset_values(regs);
  check_access_types(regs);
  check_errors_and_holes();
  check_patch_regs();
  check_interrupts();
  $display("[tb] apb_map: %0d registers, %0d accesses, most wait states %0d", regs.size(), u_apb.accesses,
           u_apb.max_waits_seen);
endtask
