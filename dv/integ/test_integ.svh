// Integration tests, each with training, DRAM initialization and then host traffic

// Short run with tracking but no drift under traffic
task automatic test_smoke();
  logic [31:0] mr6;
  longint run_cycles = 60000;
  void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
  bringup(4, mr6);
  start_traffic();
  set_tracking(1'b1);
  wait_cycles(int'(run_cycles));
  set_tracking(1'b0);
  stop_traffic();
  wait_no_request();
  check_data_path();
  check_catalpa();
  check_scheduler();
  common_figures(1'b0);
endtask

// Host traffic while Catalpa-PTS tracks a read DQS drift of one tap per 40,000
// cycles at its reset tracking interval, and while firmware loads a patch and
// runs the leveling job it changes. Each lane drifts DRIFT_TURN taps one way
// and back, even lanes upward first.
task automatic test_drift();
  logic [31:0] mr6;
  int unsigned turn = 8;
  longint run_cycles = 640000;
  longint patch_at;
  longint start;
  longint next_report;
  string patch_name = "wl_patch_mid";
  bit patched = 1'b0;
  void'($value$plusargs("DRIFT_TURN=%d", turn));
  void'($value$plusargs("DRIFT_CYCLES=%d", run_cycles));
  void'($value$plusargs("PATCH=%s", patch_name));
  patch_at = run_cycles / 3;
  bringup(turn + 2, mr6);

  start_traffic();
  u_phy.clear_worst();
  u_phy.monitor_enable = 1'b1;
  u_phy.drift_turn = turn;
  for (int l = 0; l < NumLanes; l++) u_phy.set_drift(l, DriftPeriod, (l % 2 == 0) ? 1 : -1);
  u_phy.start_drift();
  set_tracking(1'b1);
  tb_note($sformatf("drift of one tap per %0d cycles, %0d taps each way, for %0d cycles; patch %s after %0d",
                    DriftPeriod, turn, run_cycles, patch_name, patch_at));

  start = cycles;
  next_report = start + 40000;
  while (cycles - start < run_cycles) begin
    wait_cycles(1000);
    if (!patched && cycles - start >= patch_at) begin
      patch_and_level(patch_name);
      patched = 1'b1;
    end
    if (cycles >= next_report) begin
      next_report += 40000;
      tb_note($sformatf("%0d tracking windows, %0d withdrawn, drift %0d/%0d taps on lanes 0/1, worst %0d/%0d/%0d/%0d, %0d host requests checked",
                        granted[KindTracking], withdrawn[KindTracking], u_phy.drift_now(0), u_phy.drift_now(1),
                        u_phy.worst[0], u_phy.worst[1], u_phy.worst[2], u_phy.worst[3], u_host.n_rsp + u_host.n_ack));
    end
  end
  set_tracking(1'b0);
  u_phy.monitor_enable = 1'b0;
  stop_traffic();
  wait_no_request();

  check_data_path();
  check_catalpa();
  check_scheduler();
  common_figures(1'b1);
  if (granted[KindTracking] < run_cycles / 5000 / 2) begin
    tb_fail($sformatf("%0d tracking windows in %0d cycles", granted[KindTracking], run_cycles));
  end
  if (skips_met_refresh == 0) tb_fail("no tracking request met a scheduler refresh, so the skip count went unchecked");
endtask

// Checker sensitivity. A read gate placed outside its window on one lane, in an
// update window that the scheduler grants, must corrupt host reads, and the
// reference model must see it
task automatic test_mistrain();
  logic [31:0] mr6;
  int unsigned overlay_pcs;
  bit done;
  int lane = 2;
  int bad_gate;
  bringup(4, mr6);
  start_traffic();
  wait_cycles(20000);
  stop_traffic();
  if (u_host.n_errors != 0) tb_fail("host mismatches before the mistraining");

  bad_gate = (u_phy.true_gate_center(lane) > NumTaps / 2) ? u_phy.true_gate_center(lane) - 16 :
                                                              u_phy.true_gate_center(lane) + 16;
  for (int l = 0; l < NumLanes; l++) begin
    logic [31:0] word = '0;
    if (l == lane) word = (32'd1 << 31) | (32'(rd_vref[l]) << 16) | (32'(bad_gate) << 8) | 32'(wr_dqs_dly[l]);
    u_apb.write(RegParam0 + 16'(4 * (ParamApply0 + l)), word);
  end
  run_command(JobApply, 40000, 1'b0, overlay_pcs, done);
  if (granted[KindUpdate] != 1) tb_fail($sformatf("%0d update windows granted for command 7", granted[KindUpdate]));
  if (rd_gate_dly[lane] != code_t'(bad_gate)) tb_fail($sformatf("lane %0d gate %0d, applied %0d", lane, rd_gate_dly[lane], bad_gate));
  tb_note($sformatf("lane %0d read gate moved to %0d, true center %0d", lane, bad_gate, u_phy.true_gate_center(lane)));

  host_errors_expected = 1'b1;
  u_host.soft_errors = 1'b1;
  start_traffic();
  wait_cycles(20000);
  stop_traffic();
  wait_no_request();
  check_data_path();
  check_catalpa();
  check_scheduler();
  report_windows();
  tb_note($sformatf("%0d read bursts changed by the PHY model, %0d host mismatches seen by the reference model",
                    u_phy.host_rd_bursts_bad, u_host.n_errors));
  figure("mistrained_bursts_seen", u_host.n_errors, 1, "min");
  if (u_phy.host_rd_bursts_bad == 0) tb_fail("the misplaced gate changed no read burst");
endtask
