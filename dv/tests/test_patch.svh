// Patch loading, verification, swap and rejection

localparam logic [31:0] IrqPatchMask = (32'd1 << IrqPatchVerified) | (32'd1 << IrqPatchRejected) |
                                       (32'd1 << IrqPatchSwapped) | (32'd1 << IrqPatchFallback);

task automatic read_patch_status(output logic [31:0] status);
  u_apb.read(PatchStatus, status);
endtask

// ACTIVATE, then expect PATCH_VERIFIED or PATCH_REJECTED with the cause
task automatic activate_expect(bit pass, int unsigned cause, string what);
  logic [31:0] causes;
  logic [31:0] status;
  bit seen;
  u_apb.write(PatchCtrl, 32'h1);
  wait_irq_bits((32'd1 << IrqPatchVerified) | (32'd1 << IrqPatchRejected), 20000, causes, seen);
  read_patch_status(status);
  if (!seen) begin
    tb_fail($sformatf("%s: no verification outcome, PATCH_STATUS 0x%03h", what, status));
    return;
  end
  if (pass) begin
    if (!causes[IrqPatchVerified] || causes[IrqPatchRejected]) begin
      tb_fail($sformatf("%s: IRQ_STATUS 0x%03h, PATCH_STATUS 0x%03h, expected PATCH_VERIFIED", what, causes,
                        status));
    end
  end else begin
    if (!causes[IrqPatchRejected] || causes[IrqPatchVerified]) begin
      tb_fail($sformatf("%s: IRQ_STATUS 0x%03h, expected PATCH_REJECTED", what, causes));
    end
    if (status[3:0] != PatchStateRejected || status[7:4] != cause) begin
      tb_fail($sformatf("%s: PATCH_STATUS state %0d cause %0d, expected state %0d cause %0d", what,
                        status[3:0], status[7:4], PatchStateRejected, cause));
    end
    if (causes[IrqPatchSwapped]) tb_fail($sformatf("%s: PATCH_SWAPPED after a rejection", what));
  end
  clear_irq(causes & ((32'd1 << IrqPatchVerified) | (32'd1 << IrqPatchRejected)));
endtask

task automatic wait_swap(string what, logic [31:0] version, logic bank_before);
  logic [31:0] causes;
  logic [31:0] status;
  logic [31:0] data;
  bit seen;
  wait_irq_bits(32'd1 << IrqPatchSwapped, 20000, causes, seen);
  if (!seen) begin
    tb_fail($sformatf("%s: no PATCH_SWAPPED", what));
    return;
  end
  read_patch_status(status);
  if (status[3:0] != PatchStateActive) tb_fail($sformatf("%s: PATCH_STATUS state %0d after the swap", what, status[3:0]));
  if (status[8] == bank_before) tb_fail($sformatf("%s: active bank did not flip", what));
  if (status[11]) tb_fail($sformatf("%s: shadow still locked after the swap", what));
  u_apb.check(PatchActiveVersion, version, '1, {what, ": PATCH_ACTIVE_VERSION"});
  clear_irq(32'd1 << IrqPatchSwapped);
endtask

// Shadow writes refused, and the shadow left as it was
task automatic expect_shadow_locked(phex_t image, string what);
  u_apb.write(PatchImage0, ~image[PhexImageBase], 1'b1);
  u_apb.write(PatchCamLo0, 32'h0000_0003, 1'b1);
  u_apb.write(PatchVersion, 32'hFFFF, 1'b1);
  u_apb.write(PatchWords, 32'd1, 1'b1);
  u_apb.check(PatchImage0, image[PhexImageBase], '1, {what, ": IMAGE[0] after a refused write"});
  u_apb.check(PatchVersion, image[0], '1, {what, ": PATCH_VERSION after a refused write"});
endtask

task automatic enable_redirects();
  u_apb.write(PatchCtrl, 32'h4);
endtask

task automatic test_patch_wl(string name);
  phex_t image;
  bit ok;
  bit seen;
  int unsigned overlay_pcs;
  logic [31:0] status;
  bringup(1'b1);
  if (!PatchEnable) begin
    tb_fail("patch tests need PatchEnable=1");
    return;
  end
  load_phex(name, image, ok);
  if (!ok) return;
  if (phex_crc(image) != image[3]) tb_fail($sformatf("%s: image CRC 0x%08h, header 0x%08h", name, phex_crc(image), image[3]));
  read_patch_status(status);
  write_shadow(image);
  enable_redirects();
  activate_expect(1'b1, 0, name);
  u_apb.check(PatchCrcSeen, image[3], '1, {name, ": PATCH_CRC_SEEN"});
  wait_swap(name, image[0], status[8]);
  read_patch_status(status);
  if (!status[9]) tb_fail($sformatf("%s: redirects not enabled, PATCH_STATUS 0x%03h", name, status));
  tlm_set_patch(image);

  tlm_expect_job(JobWl);
  run_job(JobWl, 400000, 1'b1, overlay_pcs, seen);
  if (seen) begin
    check_job_end(JobWl, StateDone, 0);
    check_wl_run(lane_mask_all);
    tlm_check();
  end
  $display("[tb] %s: %0d STATUS reads showed an overlay PC", name, overlay_pcs);
  if (overlay_pcs == 0) tb_fail($sformatf("%s: the sequencer PC was never seen in the overlay", name));
  read_patch_status(status);
  if (status[10] || status[3:0] != PatchStateActive) tb_fail($sformatf("%s: PATCH_STATUS 0x%03h after the job", name, status));
  wait_cycles(1000);
endtask

// Cancel a rejected patch so the shadow can be written again
task automatic cancel_patch();
  u_apb.write(PatchCtrl, 32'h2);
  wait_cycles(4);
endtask

task automatic reject_case(phex_t image, int unsigned cause, string what);
  write_shadow(image);
  activate_expect(1'b0, cause, what);
  u_apb.check(PatchActiveVersion, 0, '1, {what, ": PATCH_ACTIVE_VERSION"});
  cancel_patch();
endtask

task automatic test_patch_reject();
  phex_t good;
  phex_t image;
  bit ok;
  bit seen;
  int unsigned overlay_pcs;
  logic [31:0] status;
  logic [31:0] causes;
  logic bank;
  int first_valid;
  bringup(1'b1);
  if (!PatchEnable) begin
    tb_fail("patch tests need PatchEnable=1");
    return;
  end
  load_phex("wl_patch_mid", good, ok);
  if (!ok) return;
  read_patch_status(status);
  bank = status[8];
  first_valid = -1;
  for (int i = 0; i < CamEntries; i++) if (good[PhexCamBase+2*i][0] && first_valid < 0) first_valid = i;
  if (first_valid < 0) begin
    tb_fail("wl_patch_mid has no valid CAM entry");
    return;
  end

  // Bad CRC
  image = good;
  image[3] ^= 32'h1;
  reject_case(image, RejCrc, "bad CRC");

  // Other ROM
  image = good;
  image[1] ^= 32'h8000_0000;
  reject_case(image, RejRomId, "other ROM id");

  // Version not above the active one
  image = good;
  image[0] = 0;
  reject_case(image, RejVersion, "old version");

  // Overlay offset outside the image
  image = good;
  image[PhexCamBase+2*first_valid][20:12] = 9'(image[2]);
  image[3] = phex_crc(image);
  reject_case(image, RejOffset, "offset outside the image");

  // Two entries on one ROM address
  image = good;
  for (int i = 0; i < CamEntries; i++) begin
    if (!image[PhexCamBase+2*i][0]) begin
      image[PhexCamBase+2*i] = image[PhexCamBase+2*first_valid];
      image[PhexCamBase+2*i+1] = image[PhexCamBase+2*first_valid+1];
      break;
    end
  end
  image[3] = phex_crc(image);
  reject_case(image, RejDupAddr, "duplicate ROM address");

  // Entry in the protected range
  image = good;
  image[PhexCamBase+2*first_valid][11:1] = 11'(cpt_ucode_pkg::RomIdle);
  image[3] = phex_crc(image);
  reject_case(image, RejProtected, "entry in the protected range");

  // Size
  image = good;
  image[2] = 0;
  reject_case(image, RejSize, "zero words");
  image = good;
  image[2] = 513;
  reject_case(image, RejSize, "513 words");

  read_patch_status(status);
  if (status[8] != bank) tb_fail("active bank changed by rejected patches");
  u_apb.read(RegIrqStatus, causes);
  if (causes[IrqPatchSwapped]) tb_fail("PATCH_SWAPPED after rejected patches only");

  // Shadow locked while verifying, and while pending behind a running job
  write_shadow(good);
  u_apb.write(RegCmd, JobWl);
  wait_cycles(200);
  u_apb.write(PatchCtrl, 32'h1);
  read_patch_status(status);
  if (status[3:0] == PatchStateVerifying) expect_shadow_locked(good, "verifying");
  else tb_note($sformatf("verification finished before the first shadow write, state %0d", status[3:0]));
  wait_irq_bits((32'd1 << IrqPatchVerified) | (32'd1 << IrqPatchRejected), 20000, causes, seen);
  if (!seen || !causes[IrqPatchVerified]) tb_fail($sformatf("good patch not verified, IRQ_STATUS 0x%03h", causes));
  read_patch_status(status);
  if (status[3:0] == PatchStatePending) begin
    if (!status[11]) tb_fail("shadow not reported locked while pending");
    expect_shadow_locked(good, "pending");
  end else begin
    tb_fail($sformatf("patch not pending while a job runs, state %0d", status[3:0]));
  end
  clear_irq(causes & IrqPatchMask);
  wait_irq(400000, seen);
  u_apb.read(RegIrqStatus, causes);
  if (!causes[IrqJobDone]) tb_fail($sformatf("leveling job not done, IRQ_STATUS 0x%03h", causes));
  clear_irq(causes & IrqJobMask);
  wait_swap("pending patch", good[0], bank);
  wait_cycles(500);
endtask
