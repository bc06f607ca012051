// Top-level testbench: cpt_top with the APB master, the controller model, the PHY
// and rank models and the port checks. +TEST=<name> selects the test task.

`timescale 1ns / 1ps

bind cpt_top cpt_tb_checks #(
  .NumLanes(NumLanes),
  .NumBits (NumBits)
) u_tb_checks (.*);

bind cpt_top cpt_tb_invariants #(
  .NumLanes(NumLanes),
  .NumBits (NumBits)
) u_tb_invariants (.*);

module tb
  import cpt_pkg::*;
  import cpt_dv_pkg::*;
#(
  parameter bit PatchEnable = 1'b1,
  parameter bit EccEnable = 1'b1
);

  localparam int unsigned NumLanes = EccEnable ? 5 : 4;
  localparam int unsigned NumBits = NumLanes * LaneBits;
  localparam realtime ClockPeriod = 2.5ns;

  `include "cpt_tb_regs.svh"

  logic clk;
  logic rst_n = 1'b1;
  logic phy_rst_n = 1'b1;

  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [ApbAw-1:0]  paddr;
  logic [ApbDw-1:0]  pwdata;
  logic [3:0]        pstrb;
  logic [2:0]        pprot;
  logic [ApbDw-1:0]  prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;

  logic       phymstr_req;
  logic       phymstr_ack;
  logic [1:0] phymstr_type;
  logic       phymstr_state_sel;
  logic       phymstr_cs_state;
  logic       phyupd_req;
  logic       phyupd_ack;
  logic [1:0] phyupd_type;

  dfi_cmd_t [NumPhases-1:0] mc_cmd;
  dfi_cmd_t [NumPhases-1:0] phy_cmd;

  code_t [NumBits-1:0]  rd_dq_dly;
  code_t [NumBits-1:0]  wr_dq_dly;
  code_t [NumLanes-1:0] wr_dqs_dly;
  code_t [NumLanes-1:0] rd_gate_dly;
  code_t [NumLanes-1:0] rd_vref;

  logic                               trn_wrdata_valid;
  logic [BurstBeats-1:0][NumBits-1:0] trn_wrdata;
  logic                               wl_pulse;
  logic                               cap_valid;
  logic [BurstBeats-1:0][NumBits-1:0] cap_data;
  logic [NumLanes-1:0]                cap_gate;

  logic block_owns;
  logic upd_granted;

  // Clock
  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  cpt_top #(
    .PatchEnable(PatchEnable),
    .EccEnable  (EccEnable)
  ) dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .phy_rst_ni             (phy_rst_n),
    .psel_i                 (psel),
    .penable_i              (penable),
    .pwrite_i               (pwrite),
    .paddr_i                (paddr),
    .pwdata_i               (pwdata),
    .pstrb_i                (pstrb),
    .pprot_i                (pprot),
    .prdata_o               (prdata),
    .pready_o               (pready),
    .pslverr_o              (pslverr),
    .irq_o                  (irq),
    .dfi_phymstr_req_o      (phymstr_req),
    .dfi_phymstr_ack_i      (phymstr_ack),
    .dfi_phymstr_type_o     (phymstr_type),
    .dfi_phymstr_state_sel_o(phymstr_state_sel),
    .dfi_phymstr_cs_state_o (phymstr_cs_state),
    .dfi_phyupd_req_o       (phyupd_req),
    .dfi_phyupd_ack_i       (phyupd_ack),
    .dfi_phyupd_type_o      (phyupd_type),
    .dfi_mc_cmd_i           (mc_cmd),
    .dfi_phy_cmd_o          (phy_cmd),
    .phy_rd_dq_dly_o        (rd_dq_dly),
    .phy_wr_dq_dly_o        (wr_dq_dly),
    .phy_wr_dqs_dly_o       (wr_dqs_dly),
    .phy_rd_gate_dly_o      (rd_gate_dly),
    .phy_rd_vref_o          (rd_vref),
    .phy_trn_wrdata_valid_o (trn_wrdata_valid),
    .phy_trn_wrdata_o       (trn_wrdata),
    .phy_wl_pulse_o         (wl_pulse),
    .phy_cap_valid_i        (cap_valid),
    .phy_cap_data_i         (cap_data),
    .phy_cap_gate_i         (cap_gate)
  );

  // The block's outputs keep their start values up to the first clock edge,
  // because the resets that its own flops make act only at that edge. The
  // models see an idle bus until it has passed.
  bit                       first_edge_seen = 1'b0;
  dfi_cmd_t [NumPhases-1:0] model_cmd;
  logic                     model_mstr_req;
  logic                     model_upd_req;
  logic                     model_wrdata_valid;
  logic                     model_wl_pulse;

  assign model_cmd = first_edge_seen ? phy_cmd : {NumPhases{DfiDeselect}};
  assign model_mstr_req = first_edge_seen && phymstr_req;
  assign model_upd_req = first_edge_seen && phyupd_req;
  assign model_wrdata_valid = first_edge_seen && trn_wrdata_valid;
  assign model_wl_pulse = first_edge_seen && wl_pulse;

  cpt_apb_bfm u_apb (
    .clk_i    (clk),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  cpt_dfi_mc_bfm u_mc (
    .clk_i              (clk),
    .mc_cmd_o           (mc_cmd),
    .phy_cmd_i          (model_cmd),
    .phymstr_req_i      (model_mstr_req),
    .phymstr_ack_o      (phymstr_ack),
    .phymstr_type_i     (phymstr_type),
    .phymstr_state_sel_i(phymstr_state_sel),
    .phymstr_cs_state_i (phymstr_cs_state),
    .phyupd_req_i       (model_upd_req),
    .phyupd_ack_o       (phyupd_ack),
    .phyupd_type_i      (phyupd_type),
    .block_owns_o       (block_owns),
    .upd_granted_o      (upd_granted)
  );

  cpt_phy_model #(
    .NumLanes(NumLanes),
    .NumBits (NumBits)
  ) u_phy (
    .clk_i             (clk),
    .cmd_i             (model_cmd),
    .block_owns_i      (block_owns),
    .rd_dq_i           (rd_dq_dly),
    .wr_dq_i           (wr_dq_dly),
    .wr_dqs_i          (wr_dqs_dly),
    .rd_gate_i         (rd_gate_dly),
    .rd_vref_i         (rd_vref),
    .trn_wrdata_valid_i(model_wrdata_valid),
    .trn_wrdata_i      (trn_wrdata),
    .wl_pulse_i        (model_wl_pulse),
    .cap_valid_o       (cap_valid),
    .cap_data_o        (cap_data),
    .cap_gate_o        (cap_gate)
  );

  // Bookkeeping
  string       test_name = "";
  bit          test_go = 1'b0;
  bit          test_claimed = 1'b0;
  bit          test_done = 1'b0;
  string       test_randstate;
  string       ucode_dir = "";
  int unsigned seed = 1;
  int unsigned tb_errors = 0;
  int unsigned tb_notes = 0;
  longint      cycles = 0;
  longint      max_cycles = 3000000;

  always @(posedge clk) cycles <= cycles + 1;

  function automatic void tb_fail(string msg);
    tb_errors++;
    $error("[tb] %s", msg);
  endfunction

  function automatic void tb_note(string msg);
    tb_notes++;
    $display("[tb] note: %s", msg);
  endfunction

  function automatic int unsigned total_errors();
    return tb_errors + u_apb.errors + u_mc.errors + u_phy.errors + u_phy.u_rank.errors +
           dut.u_tb_checks.errors + dut.u_tb_invariants.errors;
  endfunction

  task automatic finish_test();
    $display("[tb] errors: tb %0d apb %0d mc %0d phy %0d rank %0d checks %0d", tb_errors,
             u_apb.errors, u_mc.errors, u_phy.errors, u_phy.u_rank.errors, dut.u_tb_checks.errors);
    $display("[tb] windows: training %0d tracking %0d update %0d, withdrawn %0d/%0d/%0d, releases checked %0d",
             u_mc.windows[0], u_mc.windows[1], u_mc.windows[2], u_mc.withdrawn[0], u_mc.withdrawn[1],
             u_mc.withdrawn[2], u_mc.releases_checked);
    $display("[tb] releases: %0d checked for settled codes, fewest stable cycles %0d",
             dut.u_tb_invariants.releases_checked, dut.u_tb_invariants.settle_min_seen);
    $display("[tb] traffic: controller %0d commands, block %0d commands, %0d refreshes, %0d captures",
             u_mc.mc_commands, u_mc.block_commands, u_phy.u_rank.refreshes, u_phy.captures);
    if (total_errors() == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED", test_name);
      $fatal(1, "%0d errors", total_errors());
    end
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycles >= max_cycles) begin
      $display("[tb] watchdog: %0d cycles", cycles);
      $display("TEST %s FAILED", test_name);
      $fatal(1, "cycle watchdog expired");
    end
  end

  // Test code waits on the APB master's own clock input, so that a task of the master
  // called right after the wait sees the same edge
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge u_apb.clk_i);
  endtask

  // Resets. Both asserted and released between clock edges.
  task automatic apply_resets();
    rst_n = 1'b0;
    phy_rst_n = 1'b0;
    wait_cycles(5);
    #(ClockPeriod / 4);
    phy_rst_n = 1'b1;
    rst_n = 1'b1;
    wait_cycles(6);
    dut.u_tb_checks.enable = 1'b1;
  endtask

  // Timing registers, programmed into the block and the models alike
  ddr_timing_t timing;
  int unsigned settle = 4;
  int unsigned cmd_phase = 0;

  function automatic ddr_timing_t pick_timing(bit randomized);
    ddr_timing_t t = default_timing();
    if (randomized) begin
      t.t_rcd = 5 + $urandom_range(0, 3);
      t.t_rp = 5 + $urandom_range(0, 3);
      t.t_ras = 12 + $urandom_range(0, 4);
      t.t_rfc = 120 + $urandom_range(0, 40);
      t.t_mod = 6 + $urandom_range(0, 2);
      t.t_mrd = 2 + $urandom_range(0, 2);
      t.t_wr = 6 + $urandom_range(0, 3);
      t.t_rtp = 3 + $urandom_range(0, 2);
    end
    return t;
  endfunction

  task automatic program_timing(ddr_timing_t t);
    timing = t;
    u_mc.timing = t;
    u_phy.u_rank.timing = t;
    u_apb.write(RegTRcd, t.t_rcd);
    u_apb.write(RegTRp, t.t_rp);
    u_apb.write(RegTRas, t.t_ras);
    u_apb.write(RegTRfc, t.t_rfc);
    u_apb.write(RegTRefi, t.t_refi);
    u_apb.write(RegTCcdS, t.t_ccd_s);
    u_apb.write(RegTCcdL, t.t_ccd_l);
    u_apb.write(RegTWtrS, t.t_wtr_s);
    u_apb.write(RegTWtrL, t.t_wtr_l);
    u_apb.write(RegTRtw, t.t_rtw);
    u_apb.write(RegTRtp, t.t_rtp);
    u_apb.write(RegTWr, t.t_wr);
    u_apb.write(RegTMod, t.t_mod);
    u_apb.write(RegTMrd, t.t_mrd);
    u_apb.write(RegTWlmrd, t.t_wlmrd);
    u_apb.write(RegTWlo, t.t_wlo);
  endtask

  task automatic program_phy_port(int unsigned settle_value, int unsigned phase, int unsigned latency);
    settle = settle_value;
    cmd_phase = phase;
    u_phy.settle = settle_value;
    u_phy.capture_latency = latency;
    dut.u_tb_checks.cmd_phase = 2'(phase);
    u_apb.write(RegSettle, settle_value);
    u_apb.write(RegCmdPhase, phase);
    u_apb.write(RegCaptureTimeout, 32);
  endtask

  // Wait for irq_o, give up after a bound
  task automatic wait_irq(longint bound, output bit seen);
    longint start = cycles;
    seen = 1'b0;
    while (cycles - start < bound) begin
      wait_cycles(1);
      if (irq === 1'b1) begin
        seen = 1'b1;
        break;
      end
    end
  endtask

  // Read a result RAM word through the window
  task automatic read_result(int unsigned index, output logic [31:0] data);
    u_apb.read(RegResultBase + 16'(index * 4), data);
  endtask

  `include "cpt_tb_ucode.svh"
  `include "cpt_tb_tlm.svh"
  `include "test_apb_map.svh"
  `include "test_reset.svh"
  `include "test_wl.svh"
  `include "test_patch.svh"
  `include "test_meet.svh"
  `include "test_train.svh"
  `include "test_swap.svh"
  `include "test_recovery.svh"
  `include "test_release.svh"
  `include "test_meet_sweep.svh"
  `include "test_cmd_record.svh"
  `include "test_capture_timeout.svh"
  `include "test_release_long_rfc.svh"
  `include "test_rec_release.svh"

  // The resets start released and fall in the update region of time zero, so
  // that every flop sees an assertion edge whatever value it starts from
  initial begin
    rst_n <= 1'b0;
    phy_rst_n <= 1'b0;
    void'($value$plusargs("TEST=%s", test_name));
    seed = $urandom;
    void'($value$plusargs("SEED=%d", seed));
    // Assembler outputs: +UCODE_DIR, else build/ucode seen from a run folder two or
    // three levels below build/, or from the repository root
    if (!$value$plusargs("UCODE_DIR=%s", ucode_dir)) begin
      string candidates[4] = '{"../../ucode", "../../../ucode", "build/ucode", "../build/ucode"};
      foreach (candidates[i]) begin
        int fd;
        fd = $fopen($sformatf("%s/rom.hex", candidates[i]), "r");
        if (fd != 0) begin
          $fclose(fd);
          ucode_dir = candidates[i];
          break;
        end
      end
    end
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    u_mc.reseed(seed);
    u_phy.randomize_truth(seed, $test$plusargs("CORNER") ? 1 : 0);
    $display("[tb] test %s seed %0d PatchEnable %0d EccEnable %0d", test_name, seed, PatchEnable,
             EccEnable);
    test_randstate = process::self().get_randstate();
    test_go = 1'b1;
    wait_cycles(1);
    if (test_claimed) begin
      wait (test_done);
    end else begin
      tb_fail($sformatf("unknown test '%s'", test_name));
    end
    finish_test();
  end

  // Tests. Each one runs in a process of its own, started once the bench is set
  // up. Every task a process calls is copied into it, and a process is built as
  // one function, so a single process that called every test would give one
  // function far too large to compile in good time. The test takes over the
  // random state of the setup, so that it draws what it drew when it ran there.
`define CPT_TB_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      process::self().set_randstate(test_randstate); \
      CALL; \
      test_done = 1'b1; \
    end \
  end

  `CPT_TB_TEST("apb_map", test_apb_map())
  `CPT_TB_TEST("reset_each", test_reset_each())
  `CPT_TB_TEST("wl_basic", test_wl_basic())
  `CPT_TB_TEST("wl_grant_withheld", test_wl_grant("withhold"))
  `CPT_TB_TEST("wl_grant_last_cycle", test_wl_grant("last_cycle"))
  `CPT_TB_TEST("wl_grant_at_bound", test_wl_grant("at_bound"))
  `CPT_TB_TEST("wl_refresh_owed", test_wl_refresh())
  `CPT_TB_TEST("dfi_violation", test_dfi_violation())
  `CPT_TB_TEST("meet_param_read", test_meet_param_read())
  `CPT_TB_TEST("meet_cmd_read", test_meet_cmd_read())
  `CPT_TB_TEST("meet_result_drain", test_meet_result_drain())
  `CPT_TB_TEST("meet_cmd_during_job", test_meet_cmd_during_job())
  `CPT_TB_TEST("meet_track_during_job", test_meet_track_during_job())
  `CPT_TB_TEST("meet_abort_idle", test_meet_abort_idle())
  `CPT_TB_TEST("meet_abort_swap", test_meet_abort_swap())
  `CPT_TB_TEST("meet_irq_clear", test_meet_irq_clear())
  `CPT_TB_TEST("irq_causes", test_irq_causes())
  `CPT_TB_TEST("patch_wl_whole", test_patch_wl("wl_patch_whole"))
  `CPT_TB_TEST("patch_wl_mid", test_patch_wl("wl_patch_mid"))
  `CPT_TB_TEST("patch_reject", test_patch_reject())
  `CPT_TB_TEST("train_full", test_train_full())
  `CPT_TB_TEST("train_jobs", test_train_jobs(JobReadEye))
  `CPT_TB_TEST("train_write_eye", test_train_jobs(JobWriteEye))
  `CPT_TB_TEST("track_drift", test_track_drift())
  `CPT_TB_TEST("track_grant_withheld", test_track_grant("withhold"))
  `CPT_TB_TEST("track_grant_at_bound", test_track_grant("at_bound"))
  `CPT_TB_TEST("refresh_hold_overrun", test_refresh_hold_overrun())
  `CPT_TB_TEST("update_apply", test_update_apply())
  `CPT_TB_TEST("swap_mid_call", test_swap_mid_call())
  `CPT_TB_TEST("swap_back_to_back", test_swap_back_to_back())
  `CPT_TB_TEST("swap_shadow_locked", test_swap_shadow_locked())
  `CPT_TB_TEST("patch_protected", test_patch_protected())
  `CPT_TB_TEST("patch_mid_bad_offset", test_patch_mid_bad("offset"))
  `CPT_TB_TEST("patch_mid_bad_signature", test_patch_mid_bad("signature"))
  `CPT_TB_TEST("patch_bad_exit", test_patch_bad_exit())
  `CPT_TB_TEST("results_at_irq", test_results_at_irq())
  `CPT_TB_TEST("release_then_wait", test_release_then_wait())
  `CPT_TB_TEST("track_err_limit", test_track_err_limit())
  `CPT_TB_TEST("abort_restore", test_abort_restore())
  `CPT_TB_TEST("release_order", test_release_order())
  `CPT_TB_TEST("wb_overflow", test_wb_overflow())
  `CPT_TB_TEST("reset_in_track", test_reset_in_track())
  `CPT_TB_TEST("meet_track_with_cmd", test_meet_track_with_cmd())
  `CPT_TB_TEST("track_tick_with_cmd", test_track_tick_with_cmd())
  `CPT_TB_TEST("sweep_lane_join", test_sweep_lane_join())
  `CPT_TB_TEST("train_jobs_masked", test_train_jobs_masked())
  `CPT_TB_TEST("release_setting_race", test_release_setting_race())
  `CPT_TB_TEST("wait_bound", test_wait_bound())
  `CPT_TB_TEST("block_end_tag", test_block_end_tag())
  `CPT_TB_TEST("idle_wait_overlay", test_idle_wait_overlay())
  `CPT_TB_TEST("cmd_before_record", test_cmd_before_record())
  `CPT_TB_TEST("track_tick_error", test_track_tick_error())
  `CPT_TB_TEST("capture_timeout", test_capture_timeout())
  `CPT_TB_TEST("release_long_rfc", test_release_long_rfc())
  `CPT_TB_TEST("rec_release", test_rec_release())

`undef CPT_TB_TEST

  // Processes that draw no random numbers come last, so that those above keep
  // the random seeds that they would have without them
  always @(posedge clk) first_edge_seen <= 1'b1;

  // Assertions wait for the first clock edge. A reset that one of the block's
  // flops makes acts only at that edge when the flop starts at a random value.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

endmodule
