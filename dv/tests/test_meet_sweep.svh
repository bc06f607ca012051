// Requests that meet a running sweep or the tracking tick, and lane masks of the
// training jobs

localparam int unsigned ParamJoinDelay = 14;
localparam int unsigned ParamJoinMask = 15;

// One training job with the lane mask and the lane-join parameters, checked against
// the reference model
task automatic masked_job(int unsigned job, int unsigned mask, int unsigned join_mask, int unsigned delay,
                          longint bound, output longint took, output bit done);
  bit seen;
  string what = $sformatf("job %0d mask 0x%02h", job, mask);
  u_apb.write(RegParam0 + 16'(4 * ParamLaneMask), mask);
  u_apb.write(RegParam0 + 16'(4 * ParamJoinDelay), delay);
  u_apb.write(RegParam0 + 16'(4 * ParamJoinMask), join_mask);
  tlm_expect_job(job);
  train_command(job, bound, took, seen);
  done = 1'b0;
  if (!seen) return;
  $display("[tb] %s: %0d cycles", what, took);
  check_job_end(job, StateDone, 0);
  tlm_check(what);
  read_job_done(job, done);
endtask

// ---------------------------------------------------------------------------
// Lane mask written while a sweep runs

function automatic int join_truth(bit gate, int lane);
  return gate ? u_phy.gate_center[lane] : u_phy.wl_tap[lane];
endfunction

function automatic void set_join_truth(bit gate, int lane, int tap);
  if (gate) u_phy.gate_center[lane] = tap;
  else u_phy.wl_tap[lane] = tap;
endfunction

// The patch rewrites the edge unit's lane mask from PARAM15, PARAM14 cycles after
// SWEEP. One lane is left out of PARAM7 and joins through PARAM15, and the next lane
// leaves, once at the start of the sweep and once half way. The joining lane takes no
// trial code and its word and code keep their values, while the leaving lane finds its
// new truth. The next sweep with every lane in PARAM7 finds the joining lane's new
// truth, not a transition of the sweep it joined. +JOIN=gate runs the gate sweep,
// otherwise leveling.
task automatic test_sweep_lane_join();
  string kind = "level";
  bit gate;
  int unsigned job;
  int unsigned lane;
  int unsigned word_index;
  int unsigned cls;
  int unsigned others;
  int unsigned leaving;
  int unsigned join_mask;
  int old_truth;
  longint took;
  longint sweep_cycles;
  bit done;
  phex_t image;
  bit ok;
  logic [31:0] status;
  void'($value$plusargs("JOIN=%s", kind));
  gate = (kind == "gate");
  job = gate ? JobRg : JobWl;
  cls = gate ? PhyRdGate : PhyWrDqs;
  train_bringup(1'b1);
  if (!PatchEnable) begin
    tb_fail("the lane-join test needs PatchEnable=1");
    return;
  end
  load_phex("lane_join", image, ok);
  if (!ok) return;
  read_patch_status(status);
  write_shadow(image);
  enable_redirects();
  activate_expect(1'b1, 0, "lane_join");
  wait_swap("lane_join", image[0], status[8]);
  tlm_set_patch(image);

  // Every lane leveled and gated once, so that every lane word holds a value
  masked_job(JobWl, lane_mask_all, lane_mask_all, 0, 400000, took, done);
  if (!done) return;
  if (!gate) sweep_cycles = took;
  check_wl_results(lane_mask_all);
  masked_job(JobRg, lane_mask_all, lane_mask_all, 0, 400000, took, done);
  if (!done) return;
  if (gate) sweep_cycles = took;
  check_gate_results(lane_mask_all);

  lane = seed % NumLanes;
  others = lane_mask_all & ~(1 << lane);
  leaving = (lane + 1) % NumLanes;
  join_mask = lane_mask_all & ~(1 << leaving);
  word_index = (gate ? ResGate : ResWl) + lane;
  old_truth = join_truth(gate, lane);
  $display("[tb] %s: %s sweep, lane %0d joins and lane %0d leaves, truth %0d, sweep about %0d cycles", test_name, kind,
           lane, leaving, old_truth, sweep_cycles);

  for (int run = 0; run < 2; run++) begin
    int unsigned delay = (run == 0) ? 0 : int'(sweep_cycles / 2);
    logic [31:0] word_before;
    logic [31:0] word_after;
    logic [5:0] code_before = 6'(tlm_port(cls, lane));
    logic [5:0] code_after;
    // A new truth for each run, below the half-way tap, so that a lane that joined
    // half way would find its transition behind it
    set_join_truth(gate, lane, ((old_truth > 22) ? 20 : 30) - 6 * run);
    set_join_truth(gate, leaving, 40 + 3 * run);
    read_result(word_index, word_before);
    masked_job(job, others, join_mask, delay, 400000, took, done);
    read_result(word_index, word_after);
    code_after = 6'(tlm_port(cls, lane));
    $display("[tb] %s: joined %0d cycles after SWEEP, truth %0d, lane %0d word 0x%08h before, 0x%08h after, code %0d then %0d, %0d code changes at the port",
             test_name, delay, join_truth(gate, lane), lane, word_before, word_after, code_before, code_after, tlm_codes_seen[cls][lane].size());
    if (word_after !== word_before) begin
      tb_fail($sformatf("lane %0d joined %0d cycles into the %s sweep: result[0x%02h] changed from 0x%08h to 0x%08h",
                        lane, delay, kind, word_index, word_before, word_after));
    end
    if (tlm_codes_seen[cls][lane].size() != 0) begin
      tb_fail($sformatf("lane %0d joined %0d cycles into the %s sweep: its code took %0d trial values", lane, delay, kind,
                        tlm_codes_seen[cls][lane].size()));
    end
    if (code_after !== code_before) begin
      tb_fail($sformatf("lane %0d joined %0d cycles into the %s sweep: code changed from %0d to %0d", lane, delay,
                        kind, code_before, code_after));
    end
    if (done && gate) check_gate_results(others);
    if (done && !gate) check_wl_results(others);
  end

  // The next sweep takes the lane from its start
  set_join_truth(gate, lane, gate ? 46 : 48);
  masked_job(job, lane_mask_all, lane_mask_all, 0, 400000, took, done);
  if (done && gate) check_gate_results(lane_mask_all);
  if (done && !gate) check_wl_results(lane_mask_all);
  check_dram_modes();
  check_no_errors();
  check_train_windows();
endtask

// ---------------------------------------------------------------------------
// Tracking interval and CMD at the same idle wait

// Command 7 is written at every cycle offset around a tracking tick, one offset per
// pair of intervals. The tick time is predicted from the last tracking request that
// no command delayed. Wherever the command lands, the tracking pass of that interval
// runs, and once the command wins the idle wait its update window comes first and
// the pass follows right after it. The offsets split into one run of tracking-first
// and one of command-first outcomes.
task automatic test_track_tick_with_cmd();
  int unsigned interval = 6000;
  int unsigned span = 100;
  longint track_rises[$];
  longint update_rises[$];
  longint update_falls[$];
  longint gap;
  bit watching = 1'b1;
  bit command_first[$];
  int first_late;
  bit seen;
  logic [31:0] causes;
  void'($value$plusargs("TICK_SPAN=%d", span));
  bringup(1'b1);
  program_timing(default_timing());
  for (int k = 0; k < 3; k++) begin
    u_mc.ack_mode[k] = u_mc.AckDelay;
    u_mc.ack_delay[k] = 4;
  end
  u_mc.grant_bound[1] = 64;
  u_mc.grant_bound[2] = 4096;
  for (int k = ApplyParamLane0; k < 16; k++) u_apb.write(RegParam0 + 16'(4 * k), 0);
  fork
    begin
      logic mstr_before = 1'b0;
      logic upd_before = 1'b0;
      while (watching) begin
        wait_cycles(1);
        if (phymstr_req === 1'b1 && mstr_before !== 1'b1 && phymstr_type == 2'd0) track_rises.push_back(cycles);
        if (phyupd_req === 1'b1 && upd_before !== 1'b1) update_rises.push_back(cycles);
        if (phyupd_req !== 1'b1 && upd_before === 1'b1) update_falls.push_back(cycles);
        mstr_before = phymstr_req;
        upd_before = phyupd_req;
      end
    end
  join_none
  u_apb.write(RegTrackInterval, interval);
  // The model's idle loop takes the enable on the way back from command 6
  u_apb.write(RegCtrl, 32'h2);
  tlm_expect_job(JobTrack);
  set_tracking(1'b1);
  tlm_check("tracking on");

  // Tick period as the gap between undisturbed tracking requests
  while (track_rises.size() < 3 && cycles < 10 * interval) wait_cycles(1);
  if (track_rises.size() < 3) begin
    tb_fail("tick with command: fewer than three tracking requests");
    return;
  end
  gap = track_rises[2] - track_rises[1];
  $display("[tb] %s: tracking requests %0d cycles apart (TRACK_INTERVAL %0d)", test_name, gap, interval);
  if (track_rises[1] - track_rises[0] != gap) tb_fail("tick with command: tracking requests are not evenly spaced");

  for (int unsigned early = 0; early <= span; early++) begin
    int unsigned tracks;
    int unsigned updates;
    longint anchor;
    longint target;
    longint written;
    longint track_at;
    longint update_at;
    longint update_end;
    string what = $sformatf("command %0d cycles ahead of the predicted request", early);

    // An undisturbed pass, its window closed
    tracks = track_rises.size();
    while (track_rises.size() == tracks && cycles < track_rises[$] + 3 * gap) wait_cycles(1);
    anchor = track_rises[$];
    while (phymstr_req === 1'b1) wait_cycles(1);
    tlm_expect_job(ApplyJob);
    target = anchor + gap - longint'(early);
    if (cycles >= target) begin
      tb_fail($sformatf("%s: the testbench is late for its write", what));
      break;
    end
    // Counted ahead of the wait, because at offset 0 the request rises in the
    // write's own cycle and the monitor may push it before or after this process
    tracks = track_rises.size();
    updates = update_rises.size();
    wait_cycles(int'(target - cycles));
    written = cycles;
    u_apb.write(RegCmd, ApplyJob);
    while ((track_rises.size() == tracks || update_falls.size() <= updates || phymstr_req === 1'b1) &&
           cycles - written < 4000) begin
      wait_cycles(1);
    end
    if (update_falls.size() <= updates) begin
      tb_fail($sformatf("%s: no update window", what));
      break;
    end
    update_at = update_rises[updates];
    update_end = update_falls[updates];
    if (track_rises.size() == tracks) begin
      tb_fail($sformatf("%s: the tracking pass of this interval never ran, its tick was lost", what));
      track_at = update_end + 4000;
    end else begin
      track_at = track_rises[tracks];
    end
    command_first.push_back(update_at < track_at);
    if ($test$plusargs("TICK_VERBOSE") || early % 10 == 0 || (command_first.size() > 1 && command_first[$] != command_first[$-1])) begin
      $display("[tb] %s: CMD at %0d, update request %0d, released %0d, tracking request %0d", what,
               written - (anchor + gap), update_at - (anchor + gap), update_end - (anchor + gap),
               track_at - (anchor + gap));
    end
    if (track_rises.size() > tracks && update_at < track_at && track_at - update_end > 400) begin
      tb_fail($sformatf("%s: tracking request %0d cycles after the update window ended", what, track_at - update_end));
    end
    wait_for_job_causes(4000, causes, seen);
    if (!seen) begin
      tb_fail($sformatf("%s: command 7 did not end", what));
      break;
    end
    check_job_end(ApplyJob, StateDone, 0);
    tlm_check(what);
  end
  watching = 1'b0;

  if (!single_switch(command_first, first_late)) begin
    tb_fail("tick with command: the offsets do not split into tracking-first and command-first runs");
  end else begin
    $display("[tb] %s: the command ran first when written %0d or more cycles ahead of the predicted request",
             test_name, first_late);
  end
  set_tracking(1'b0);
  check_no_errors();
  check_train_windows();
endtask

// ---------------------------------------------------------------------------
// Lane masks of the training jobs

// Every training command with a lane mask that leaves lanes out, after full training
// of every lane. The reference model checks that the words of the lanes outside the
// mask keep their values, and the lanes inside are checked against the truth.
task automatic test_train_jobs_masked();
  longint took;
  bit done;
  int unsigned mask;
  train_bringup(1'b1);
  masked_job(JobFull, lane_mask_all, lane_mask_all, 0, TrainBudget, took, done);
  if (!done) return;
  for (int unsigned job = JobWl; job <= JobFull; job++) begin
    do mask = $urandom_range(1, (1 << MaxLanes) - 1) & lane_mask_all;
    while (mask == 0 || mask == lane_mask_all);
    masked_job(job, mask, mask, 0, TrainBudget, took, done);
    if (!done) continue;
    if (job == JobWl || job == JobFull) check_wl_results(mask);
    if (job == JobRg || job == JobFull) check_gate_results(mask);
    if (job == JobReadEye || job == JobFull) check_read_results(mask);
    if (job == JobWriteEye || job == JobFull) check_write_results(mask);
  end
  check_trained_modes();
  check_no_errors();
  check_train_windows();
endtask
