// Live bank swaps, shadow locking and protected-range rejection, with the helpers
// that the recovery tests share

localparam int unsigned PhyCodesW = (2 * NumBits + 3 * NumLanes) * DelayW;
localparam int unsigned ResMarker = 8'h07;
localparam logic [31:0] IrqErrorMask = (32'd1 << IrqFatal) | (32'd1 << IrqChecker) |
                                       (32'd1 << IrqPatchFallback) | (32'd1 << IrqCaptureErr) |
                                       (32'd1 << IrqDfiErr);

typedef logic [PhyCodesW-1:0] phy_codes_t;

function automatic phy_codes_t current_codes();
  return {rd_dq_dly, wr_dq_dly, wr_dqs_dly, rd_gate_dly, rd_vref};
endfunction

// First differing code, for messages
function automatic string codes_diff(phy_codes_t seen, phy_codes_t expected);
  for (int k = 0; k < PhyCodesW / DelayW; k++) begin
    if (seen[k*DelayW+:DelayW] != expected[k*DelayW+:DelayW]) begin
      return $sformatf("code %0d of %0d is %0d, expected %0d (%0d codes differ)", k, PhyCodesW / DelayW,
                       seen[k*DelayW+:DelayW], expected[k*DelayW+:DelayW], codes_count_diff(seen, expected));
    end
  end
  return "equal";
endfunction

function automatic int codes_count_diff(phy_codes_t seen, phy_codes_t expected);
  int count = 0;
  for (int k = 0; k < PhyCodesW / DelayW; k++) if (seen[k*DelayW+:DelayW] != expected[k*DelayW+:DelayW]) count++;
  return count;
endfunction

// Even parity in bit 31
function automatic logic [31:0] with_parity(logic [31:0] word);
  word[31] = 1'b0;
  word[31] = ^word;
  return word;
endfunction

task automatic load_patch(string name, int unsigned version, output phex_t image, output bit ok);
  load_phex(name, image, ok);
  if (ok) image[0] = version;
endtask

// Shadow, ACTIVATE, verification and the swap at the next safe point
task automatic install_patch(phex_t image, string what);
  logic [31:0] status;
  read_patch_status(status);
  write_shadow(image);
  activate_expect(1'b1, 0, what);
  wait_swap(what, image[0], status[8]);
endtask

// Set where tracking runs beside the jobs. A tick that comes during a job stays
// pending and is taken at the next idle wait, so a tracking window may follow the
// job's own, and its request waits for the job's release.
bit tracking_follows = 1'b0;

// Job end after an expected error path. Error causes outside allowed fail, and
// only the job causes and the allowed ones are cleared.
task automatic finish_job(int unsigned job, int unsigned state, int unsigned why, logic [31:0] allowed,
                          string what, output logic [31:0] causes);
  logic [31:0] status;
  longint start = cycles;
  u_apb.read(RegStatus, status);
  while (status[StatusWinHeld] && cycles - start < 20000) u_apb.read(RegStatus, status);
  if (tracking_follows) begin
    int unsigned tracking_windows = u_mc.windows[1];
    longint quiet = cycles;
    while (cycles - quiet < 64 && cycles - start < 20000) begin
      if (phymstr_req === 1'b1 && phymstr_type != 2'd0) break;
      if (phymstr_req === 1'b1 || status[StatusWinHeld]) quiet = cycles;
      u_apb.read(RegStatus, status);
    end
    if (u_mc.windows[1] != tracking_windows) $display("[tb] %s: a tracking window followed the job", what);
  end
  u_apb.read(RegIrqStatus, causes);
  $display("[tb] %s: STATUS 0x%08h IRQ_STATUS 0x%03h", what, status, causes);
  if (status[15:0] != 16'((why << 12) | (state << 8) | job)) begin
    tb_fail($sformatf("%s: STATUS[15:0] 0x%04h, expected job %0d state %0d reason %0d", what, status[15:0], job,
                      state, why));
  end
  if (status[StatusWinHeld]) tb_fail($sformatf("%s: window still held", what));
  if (dfi_phymstr_req_o_seen() || phyupd_req) tb_fail($sformatf("%s: a window request is still high", what));
  if ((causes & IrqJobMask & ~(32'd1 << IrqFatal)) != ((state == StateDone) ? (32'd1 << IrqJobDone) : (32'd1 << IrqJobFailed))) begin
    tb_fail($sformatf("%s: IRQ_STATUS 0x%03h has the wrong job causes", what, causes));
  end
  if (causes & IrqErrorMask & ~allowed) tb_fail($sformatf("%s: unexpected error causes in IRQ_STATUS 0x%03h", what, causes));
  clear_irq(causes & (IrqJobMask | IrqErrorMask));
endtask

function automatic bit dfi_phymstr_req_o_seen();
  return phymstr_req === 1'b1;
endfunction

// A leveling job that must end clean; returns the marker word
task automatic clean_wl_job(string what, output logic [31:0] marker, output int unsigned overlay_pcs,
                            input bit check_clean = 1'b1);
  bit seen;
  logic [31:0] causes;
  run_job(JobWl, 400000, 1'b1, overlay_pcs, seen);
  if (!seen) return;
  finish_job(JobWl, StateDone, 0, '0, what, causes);
  check_wl_results(lane_mask_all);
  check_dram_modes();
  if (check_clean) check_no_errors();
  u_apb.allow_unknown = 1'b1;
  read_result(ResMarker, marker);
  u_apb.allow_unknown = 1'b0;
  $display("[tb] %s: marker 0x%08h, %0d STATUS reads in the overlay", what, marker, overlay_pcs);
endtask

// Corner case: a swap requested while the patched leveling routine is mid-call
task automatic test_swap_mid_call();
  phex_t first;
  phex_t second;
  bit ok;
  bit seen;
  logic [31:0] marker;
  logic [31:0] status;
  logic [31:0] causes;
  int unsigned overlay_pcs;
  longint start;
  bringup(1'b1);
  load_patch("swap_marker_a", 1, first, ok);
  if (!ok) return;
  load_patch("swap_marker_b", 2, second, ok);
  if (!ok) return;
  install_patch(first, "marker A");
  clean_wl_job("job on marker A", marker, overlay_pcs);
  if (marker != 32'hA5A1) tb_fail($sformatf("marker 0x%08h after the job on patch A", marker));
  write_shadow(second);

  // ACTIVATE while the sequencer is inside rt_wl, called from the job driver
  u_apb.write(RegCmd, JobWl);
  start = cycles;
  do begin
    u_apb.read(RegStatus, status);
  end while (!(status[31:20] >= cpt_ucode_pkg::RomWlCfg && status[31:20] < cpt_ucode_pkg::RomWlExit) &&
             cycles - start < 20000);
  $display("[tb] ACTIVATE with the sequencer PC at 0x%03h, STATUS 0x%08h", status[31:20], status);
  if (status[31:20] < cpt_ucode_pkg::RomWlCfg || status[31:20] >= cpt_ucode_pkg::RomWlExit) begin
    tb_fail("the leveling routine was never seen running");
  end
  activate_expect(1'b1, 0, "marker B");
  read_patch_status(status);
  if (status[3:0] != PatchStatePending) tb_fail($sformatf("PATCH_STATUS state %0d while the job runs, expected pending", status[3:0]));

  wait_irq(400000, seen);
  u_apb.read(RegIrqStatus, causes);
  if (!seen || !causes[IrqJobDone]) tb_fail($sformatf("job with a pending swap did not end, IRQ_STATUS 0x%03h", causes));
  if (causes[IrqPatchSwapped]) tb_fail("PATCH_SWAPPED before the job ended");
  u_apb.allow_unknown = 1'b1;
  read_result(ResMarker, marker);
  u_apb.allow_unknown = 1'b0;
  if (marker != 32'hA5A1) tb_fail($sformatf("marker 0x%08h, the job finished on the new bank", marker));
  finish_job(JobWl, StateDone, 0, '0, "job with a pending swap", causes);
  check_wl_results(lane_mask_all);
  check_no_errors();
  wait_swap("marker B", second[0], status[8]);

  clean_wl_job("job on marker B", marker, overlay_pcs);
  if (marker != 32'hB5B2) tb_fail($sformatf("marker 0x%08h after the job on patch B", marker));
  check_windows();
  wait_cycles(500);
endtask

// Repeated swaps at the idle wait, each version higher, and jobs between them
task automatic test_swap_back_to_back();
  string names[6] = '{"swap_marker_a", "wl_patch_mid", "swap_marker_b", "wl_patch_whole", "swap_marker_c", "wl_patch_mid"};
  logic [31:0] markers[6] = '{32'hA5A1, 32'hA5A1, 32'hB5B2, 32'hB5B2, 32'hC5C3, 32'hC5C3};
  phex_t image;
  bit ok;
  logic [31:0] marker;
  int unsigned overlay_pcs;
  bringup(1'b1);
  if ($test$plusargs("TRACK")) begin
    tracking_follows = 1'b1;
    u_mc.ack_delay[1] = 4;
    u_mc.grant_bound[1] = 1000;
    u_apb.write(RegTrackGrantBound, 1000);
    u_apb.write(RegTrackInterval, 3000);
    u_apb.write(RegCtrl, 32'h2);
    enable_tracking_job();
  end

  // Three swaps with no job between them
  for (int k = 0; k < 3; k++) begin
    load_patch(names[k], k + 1, image, ok);
    if (!ok) return;
    install_patch(image, $sformatf("%s as version %0d", names[k], k + 1));
    check_no_errors();
  end
  clean_wl_job("job after three swaps", marker, overlay_pcs);
  if (marker != markers[2]) tb_fail($sformatf("marker 0x%08h, expected 0x%08h", marker, markers[2]));

  // Then one job after every swap
  for (int k = 3; k < 6; k++) begin
    load_patch(names[k], k + 1, image, ok);
    if (!ok) return;
    install_patch(image, $sformatf("%s as version %0d", names[k], k + 1));
    clean_wl_job($sformatf("job on version %0d", k + 1), marker, overlay_pcs);
    if (marker != markers[k]) tb_fail($sformatf("marker 0x%08h on version %0d, expected 0x%08h", marker, k + 1, markers[k]));
    if (overlay_pcs == 0) tb_note($sformatf("no STATUS read caught the PC in the overlay on version %0d", k + 1));
  end
  $display("[tb] tracking windows %0d, skipped %0d", u_mc.windows[1], u_mc.withdrawn[1]);
  wait_cycles(500);
endtask

task automatic enable_tracking_job();
  logic [31:0] causes;
  bit seen;
  u_apb.write(RegCmd, JobTrack);
  wait_irq_bits((32'd1 << IrqJobDone) | (32'd1 << IrqJobFailed), 20000, causes, seen);
  if (!seen || !causes[IrqJobDone]) tb_fail($sformatf("tracking command not done, IRQ_STATUS 0x%03h", causes));
  clear_irq(causes & IrqJobMask);
endtask

// Shadow writes from ACTIVATE through the swap cycle: every write before the
// swap is refused, and the image that becomes active runs unchanged
task automatic stream_shadow_writes(phex_t image, int unsigned offset, string what, output longint refused_last,
                                    output longint accepted_first, output longint irq_rise);
  logic [31:0] rdata;
  bit err;
  bit timed_out;
  int unsigned words = image[2];
  int unsigned k = 0;
  int unsigned accepted = 0;
  longint start = cycles;
  refused_last = -1;
  accepted_first = -1;
  irq_rise = -1;
  while (accepted < 4 && cycles - start < 400000) begin
    u_apb.access(1'b1, PatchImage0 + 16'(4 * ((k + offset) % words)), ~image[PhexImageBase+(k+offset)%words], 4'hF,
                 rdata, err, timed_out);
    if (timed_out) begin
      tb_fail($sformatf("%s: shadow write timed out", what));
      return;
    end
    if (irq === 1'b1 && irq_rise < 0) irq_rise = cycles;
    if (err) begin
      refused_last = cycles;
      if (accepted_first >= 0) tb_fail($sformatf("%s: shadow write refused in cycle %0d after one was accepted", what, cycles));
    end else begin
      if (accepted_first < 0) accepted_first = cycles;
      accepted++;
    end
    k++;
  end
  if (irq_rise < 0) begin
    wait_irq(1000, err);
    irq_rise = cycles;
  end
endtask

task automatic test_swap_shadow_locked();
  string names[3] = '{"swap_marker_a", "swap_marker_b", "swap_marker_c"};
  logic [31:0] markers[3] = '{32'hA5A1, 32'hB5B2, 32'hC5C3};
  phex_t image;
  bit ok;
  logic [31:0] marker;
  logic [31:0] status;
  logic [31:0] causes;
  longint refused_last;
  longint accepted_first;
  longint irq_rise;
  int unsigned overlay_pcs;
  bringup(1'b1);
  for (int k = 0; k < 5; k++) begin
    int unsigned pick = k % 3;
    load_patch(names[pick], k + 1, image, ok);
    if (!ok) return;
    read_patch_status(status);
    write_shadow(image);
    u_apb.read(RegIrqStatus, causes);
    clear_irq(causes);
    // The last pass activates during a job, so the writes also meet a long pending state
    if (k == 4) begin
      u_apb.write(RegCmd, JobWl);
      wait_cycles(1500);
    end
    // Only the swap raises the interrupt while the writes run
    u_apb.write(RegIrqEnable, (32'd1 << IrqPatchSwapped) | IrqErrorMask);
    u_apb.write(PatchCtrl, 32'h1);
    wait_cycles(k % 4);
    stream_shadow_writes(image, k, $sformatf("pass %0d", k), refused_last, accepted_first, irq_rise);
    $display("[tb] pass %0d: last refused write %0d, first accepted write %0d cycles from the interrupt", k,
             refused_last - irq_rise, accepted_first - irq_rise);
    if (refused_last < 0) tb_fail($sformatf("pass %0d: no shadow write was refused", k));
    if (accepted_first >= 0 && accepted_first < irq_rise - 2) begin
      tb_fail($sformatf("pass %0d: shadow write accepted %0d cycles before the swap interrupt", k,
                        irq_rise - accepted_first));
    end
    u_apb.read(RegIrqStatus, causes);
    if (!causes[IrqPatchSwapped] || !causes[IrqPatchVerified]) tb_fail($sformatf("pass %0d: IRQ_STATUS 0x%03h", k, causes));
    if (k == 4) begin
      if (!causes[IrqJobDone]) tb_fail($sformatf("pass %0d: swap before the job ended, IRQ_STATUS 0x%03h", k, causes));
      u_apb.allow_unknown = 1'b1;
      read_result(ResMarker, marker);
      u_apb.allow_unknown = 1'b0;
      if (marker != markers[(k-1)%3]) tb_fail($sformatf("pass %0d: the running job saw marker 0x%08h", k, marker));
      finish_job(JobWl, StateDone, 0, '0, "job during the pending swap", causes);
    end
    clear_irq(causes);
    u_apb.write(RegIrqEnable, IrqJobMask | IrqErrorMask);
    wait_swap_done(image[0], status[8], $sformatf("pass %0d", k));
    clean_wl_job($sformatf("job after pass %0d", k), marker, overlay_pcs);
    if (marker != markers[pick]) tb_fail($sformatf("pass %0d: marker 0x%08h, expected 0x%08h", k, marker, markers[pick]));
  end
  $display("[tb] invariants: %0d locked shadow writes refused", dut.u_tb_invariants.locked_writes_refused);
  wait_cycles(500);
endtask

task automatic wait_swap_done(logic [31:0] version, logic bank_before, string what);
  logic [31:0] status;
  read_patch_status(status);
  if (status[3:0] != PatchStateActive || status[8] == bank_before || status[11]) begin
    tb_fail($sformatf("%s: PATCH_STATUS 0x%03h after the swap", what, status));
  end
  u_apb.check(PatchActiveVersion, version, '1, {what, ": PATCH_ACTIVE_VERSION"});
endtask

// Entries in the protected range are rejected with cause 6, ahead of the CRC
task automatic test_patch_protected();
  phex_t good;
  phex_t image;
  bit ok;
  int first_valid = -1;
  logic [31:0] marker;
  int unsigned overlay_pcs;
  logic [10:0] addresses[5] = '{cpt_ucode_pkg::ProtLo, 11'(cpt_ucode_pkg::RomRecovery), 11'(cpt_ucode_pkg::RomIdle),
                                11'(cpt_ucode_pkg::RomIdleTrack), cpt_ucode_pkg::ProtHi};
  bringup(1'b0);
  load_patch("swap_marker_a", 1, good, ok);
  if (!ok) return;
  for (int i = 0; i < CamEntries; i++) if (good[PhexCamBase+2*i][0] && first_valid < 0) first_valid = i;
  if (first_valid < 0) begin
    tb_fail("swap_marker_a has no valid CAM entry");
    return;
  end
  foreach (addresses[a]) begin
    image = good;
    image[PhexCamBase+2*first_valid][11:1] = addresses[a];
    image[3] = phex_crc(image);
    reject_case(image, RejProtected, $sformatf("entry at 0x%03h", addresses[a]));
  end

  // A mid-block entry on the last protected word
  image = good;
  image[PhexCamBase+2*first_valid][11:1] = cpt_ucode_pkg::ProtHi;
  image[PhexCamBase+2*first_valid+1][7:0] = 8'd1;
  image[3] = phex_crc(image);
  reject_case(image, RejProtected, "mid-block entry at the last protected word");

  // Protected range is checked before the CRC
  image = good;
  image[PhexCamBase+2*first_valid][11:1] = 11'(cpt_ucode_pkg::RomIdle);
  image[3] = phex_crc(image) ^ 32'h1;
  reject_case(image, RejProtected, "protected entry with a bad CRC");

  install_patch(good, "good patch after the rejections");
  clean_wl_job("job after the rejections", marker, overlay_pcs);
  if (marker != 32'hA5A1) tb_fail($sformatf("marker 0x%08h", marker));
  wait_cycles(500);
endtask
