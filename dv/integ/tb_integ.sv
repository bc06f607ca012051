// Integration bench with the scheduler as the memory controller in front of Catalpa-PTS

`timescale 1ns / 1ps

bind cpt_top cpt_tb_checks #(
  .NumLanes(NumLanes),
  .NumBits (NumBits)
) u_tb_checks (.*);

bind cpt_top cpt_tb_invariants #(
  .NumLanes(NumLanes),
  .NumBits (NumBits)
) u_tb_invariants (.*);

module tb_integ
  import cpt_pkg::*;
  import cpt_dv_pkg::*;
();

  // The scheduler needs the ECC lane, and the patch step the patch manager
  localparam bit PatchEnable = 1'b1;
  localparam bit EccEnable = 1'b1;
  localparam int unsigned NumLanes = 5;
  localparam int unsigned NumBits = NumLanes * LaneBits;
  localparam realtime ClockPeriod = 2.5ns;

  localparam int unsigned McsPhaseW = 2 * cpt_mcs_pkg::BeatW;

  `include "cpt_tb_regs.svh"

  // Both blocks lay out a command phase alike, so the port is a bit copy
  if ($bits(cpt_pkg::dfi_cmd_t) != $bits(cpt_mcs_pkg::dfi_cmd_t)) begin : g_cmd_layout
    $error("dfi_cmd_t widths differ between the two blocks");
  end
  if (McsPhaseW != 2 * NumBits) begin : g_data_layout
    $error("a scheduler data phase is not two beats of the PHY's bits");
  end

  logic clk;
  logic cpt_rst_n = 1'b1;
  logic phy_rst_n = 1'b1;
  logic mcs_rst_n = 1'b1;

  // Catalpa-PTS APB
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

  // Scheduler APB
  logic                            mcs_psel;
  logic                            mcs_penable;
  logic                            mcs_pwrite;
  logic [cpt_mcs_pkg::ApbAw-1:0]   mcs_paddr;
  logic [cpt_mcs_pkg::ApbDw-1:0]   mcs_pwdata;
  logic [3:0]                      mcs_pstrb;
  logic [2:0]                      mcs_pprot;
  logic [cpt_mcs_pkg::ApbDw-1:0]   mcs_prdata;
  logic                            mcs_pready;
  logic                            mcs_pslverr;
  logic                            mcs_irq;

  // Host port
  logic                   req_valid;
  logic                   req_ready;
  cpt_mcs_pkg::host_req_t req;
  logic                   rsp_valid;
  logic                   rsp_ready;
  cpt_mcs_pkg::rd_rsp_t   rsp;
  logic                   ack_valid;
  logic                   ack_ready;
  cpt_mcs_pkg::wr_ack_t   ack;

  // DFI between the blocks
  cpt_mcs_pkg::dfi_cmd_t [NumPhases-1:0] mcs_cmd;
  dfi_cmd_t [NumPhases-1:0]              mc_cmd;
  dfi_cmd_t [NumPhases-1:0]              phy_cmd;
  logic [NumPhases-1:0]                  wrdata_en;
  cpt_mcs_pkg::dfi_data_t                wrdata;
  logic [NumPhases-1:0]                  rddata_en;
  logic [NumPhases-1:0]                  rddata_valid;
  cpt_mcs_pkg::dfi_data_t                rddata;

  logic       phymstr_req;
  logic       phymstr_ack;
  logic [1:0] phymstr_type;
  logic       phymstr_state_sel;
  logic       phymstr_cs_state;
  logic       phyupd_req;
  logic       phyupd_ack;
  logic [1:0] phyupd_type;

  // PHY training port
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

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  typedef dfi_cmd_t [NumPhases-1:0] cpt_phases_t;
  assign mc_cmd = cpt_phases_t'(mcs_cmd);

  cpt_mcs_top u_mcs (
    .clk_i                  (clk),
    .rst_ni                 (mcs_rst_n),
    .psel_i                 (mcs_psel),
    .penable_i              (mcs_penable),
    .pwrite_i               (mcs_pwrite),
    .paddr_i                (mcs_paddr),
    .pwdata_i               (mcs_pwdata),
    .pstrb_i                (mcs_pstrb),
    .pprot_i                (mcs_pprot),
    .prdata_o               (mcs_prdata),
    .pready_o               (mcs_pready),
    .pslverr_o              (mcs_pslverr),
    .irq_o                  (mcs_irq),
    .req_valid_i            (req_valid),
    .req_ready_o            (req_ready),
    .req_i                  (req),
    .rsp_valid_o            (rsp_valid),
    .rsp_ready_i            (rsp_ready),
    .rsp_o                  (rsp),
    .ack_valid_o            (ack_valid),
    .ack_ready_i            (ack_ready),
    .ack_o                  (ack),
    .dfi_cmd_o              (mcs_cmd),
    .dfi_wrdata_en_o        (wrdata_en),
    .dfi_wrdata_o           (wrdata),
    .dfi_rddata_en_o        (rddata_en),
    .dfi_rddata_valid_i     (rddata_valid),
    .dfi_rddata_i           (rddata),
    .dfi_phymstr_req_i      (phymstr_req),
    .dfi_phymstr_type_i     (phymstr_type),
    .dfi_phymstr_state_sel_i(phymstr_state_sel),
    .dfi_phymstr_cs_state_i (phymstr_cs_state),
    .dfi_phymstr_ack_o      (phymstr_ack),
    .dfi_phyupd_req_i       (phyupd_req),
    .dfi_phyupd_type_i      (phyupd_type),
    .dfi_phyupd_ack_o       (phyupd_ack)
  );

  cpt_top #(
    .PatchEnable(PatchEnable),
    .EccEnable  (EccEnable)
  ) dut (
    .clk_i                  (clk),
    .rst_ni                 (cpt_rst_n),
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

  // Grant books as Catalpa-PTS keeps them. It owns the bus from the cycle
  // after it sees the acknowledge until its request falls.
  logic mstr_granted_q = 1'b0;
  logic block_owns;

  always @(posedge clk) begin
    if (phymstr_req !== 1'b1) mstr_granted_q <= 1'b0;
    else if (phymstr_ack === 1'b1) mstr_granted_q <= 1'b1;
  end
  assign block_owns = mstr_granted_q && phymstr_req === 1'b1;

  // The blocks' outputs keep their start values up to the first clock edge
  bit                       first_edge_seen = 1'b0;
  dfi_cmd_t [NumPhases-1:0] model_cmd;
  logic                     model_wrdata_valid;
  logic                     model_wl_pulse;
  logic [NumPhases-1:0]     model_wrdata_en;
  logic [NumPhases-1:0]     model_rddata_en;

  assign model_cmd = first_edge_seen ? phy_cmd : {NumPhases{DfiDeselect}};
  assign model_wrdata_valid = first_edge_seen && trn_wrdata_valid;
  assign model_wl_pulse = first_edge_seen && wl_pulse;
  assign model_wrdata_en = first_edge_seen ? wrdata_en : '0;
  assign model_rddata_en = first_edge_seen ? rddata_en : '0;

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

  cpt_mcs_apb_bfm u_mcs_apb (
    .clk_i    (clk),
    .rst_ni   (mcs_rst_n),
    .psel_o   (mcs_psel),
    .penable_o(mcs_penable),
    .pwrite_o (mcs_pwrite),
    .paddr_o  (mcs_paddr),
    .pwdata_o (mcs_pwdata),
    .pstrb_o  (mcs_pstrb),
    .pprot_o  (mcs_pprot),
    .prdata_i (mcs_prdata),
    .pready_i (mcs_pready),
    .pslverr_i(mcs_pslverr)
  );

  cpt_mcs_host_bfm u_host (
    .clk_i      (clk),
    .rst_ni     (mcs_rst_n),
    .req_valid_o(req_valid),
    .req_ready_i(req_ready),
    .req_o      (req),
    .rsp_valid_i(rsp_valid),
    .rsp_ready_o(rsp_ready),
    .rsp_i      (rsp),
    .ack_valid_i(ack_valid),
    .ack_ready_o(ack_ready),
    .ack_i      (ack)
  );

  cpt_phy_model #(
    .NumLanes(NumLanes),
    .NumBits (NumBits),
    .HostData(1'b1)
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
    .cap_gate_o        (cap_gate),
    .dfi_wrdata_en_i   (model_wrdata_en),
    .dfi_wrdata_i      (wrdata),
    .dfi_rddata_en_i   (model_rddata_en),
    .dfi_rddata_valid_o(rddata_valid),
    .dfi_rddata_o      (rddata)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  string       test_name = "";
  bit          test_go = 1'b0;
  bit          test_claimed = 1'b0;
  bit          test_done = 1'b0;
  string       test_randstate;
  string       ucode_dir = "";
  int unsigned seed = 1;
  int unsigned tb_errors = 0;
  longint      cycles = 0;
  longint      max_cycles = 4000000;
  // Host mismatches are the expected outcome of a test that mistrains on purpose
  bit          host_errors_expected = 1'b0;
  // Port checks start once the resets have been applied
  bit          checks_on = 1'b0;

  always @(posedge clk) cycles <= cycles + 1;

  function automatic void tb_fail(string msg);
    tb_errors++;
    $error("[tb] cycle %0d: %s", cycles, msg);
  endfunction

  function automatic void tb_note(string msg);
    $display("[tb] cycle %0d: %s", cycles, msg);
  endfunction

  function automatic int unsigned total_errors();
    return tb_errors + u_apb.errors + u_phy.errors + u_phy.u_rank.errors + dut.u_tb_checks.errors +
           dut.u_tb_invariants.errors + (host_errors_expected ? 0 : u_host.n_errors);
  endfunction

  // A figure against its target, with the rule "max", "below", "min" or "equal"
  function automatic void figure(string name, longint value, longint target, string rule);
    bit ok;
    $display("FIGURE %s %0d %0d", name, value, target);
    case (rule)
      "max": ok = value <= target;
      "below": ok = value < target;
      "min": ok = value >= target;
      default: ok = value == target;
    endcase
    if (!ok) tb_fail($sformatf("figure %s is %0d, target %s %0d", name, value, rule, target));
  endfunction

  task automatic finish_test();
    $display("[tb] errors: tb %0d apb %0d phy %0d rank %0d checks %0d invariants %0d host %0d", tb_errors,
             u_apb.errors, u_phy.errors, u_phy.u_rank.errors, dut.u_tb_checks.errors,
             dut.u_tb_invariants.errors, u_host.n_errors);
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

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge u_apb.clk_i);
  endtask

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

  task automatic read_result(int unsigned index, output logic [31:0] data);
    u_apb.read(RegResultBase + 16'(index * 4), data);
  endtask

  `include "cpt_tb_ucode.svh"

  // ---------------------------------------------------------------------------
  // Settings of both blocks
  // ---------------------------------------------------------------------------

  // Catalpa-PTS port settings of its drift test
  localparam int unsigned CaptureLatency = 24;
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned CmdPhase = 1;
  localparam int unsigned TrainBursts = 1;

  localparam int unsigned JobFull = 5;
  localparam int unsigned JobApply = 7;
  localparam int unsigned ResMr6 = 8'h1E;
  localparam int unsigned ParamApply0 = 11;
  localparam int unsigned ErrClasses = 12;

  localparam logic [31:0] IrqJobMask = (32'd1 << IrqJobDone) | (32'd1 << IrqJobFailed) | (32'd1 << IrqFatal);
  localparam logic [31:0] IrqErrorMask = (32'd1 << IrqJobFailed) | (32'd1 << IrqFatal) | (32'd1 << IrqChecker) |
                                         (32'd1 << IrqPatchFallback) | (32'd1 << IrqCaptureErr) |
                                         (32'd1 << IrqDfiErr);

  // Targets
  localparam int TrackTolerance = 2;
  localparam int unsigned TrackWindowLimit = 200;
  localparam int unsigned DriftPeriod = 40000;
  localparam int OwedLimit = 8;
  localparam int StaticTolerance = 1;
  localparam int unsigned McsTRfc = 140;

  // Scheduler DFI timing. RD_LATENCY is moved off its reset value of 16 so
  // that the PHY model is seen to follow the programmed value.
  int unsigned rd_latency = 20;
  int unsigned wr_delay = 4;
  int unsigned t_refi = 3120;

  // Scheduler error causes, all but DECODE_ERR, CMDQ_DONE and SCRUB_PASS
  localparam logic [31:0] McsErrorCauses = 32'h2FE;

  // The rank checks the weaker of the two blocks' timings, which are
  // Catalpa-PTS's reset values, so each block is held to what it is programmed for
  task automatic program_catalpa();
    ddr_timing_t timing;
    timing = default_timing();
    u_phy.u_rank.timing = timing;
    u_apb.write(RegTRcd, timing.t_rcd);
    u_apb.write(RegTRp, timing.t_rp);
    u_apb.write(RegTRas, timing.t_ras);
    u_apb.write(RegTRfc, timing.t_rfc);
    u_apb.write(RegTRefi, t_refi);
    u_apb.write(RegTCcdS, timing.t_ccd_s);
    u_apb.write(RegTCcdL, timing.t_ccd_l);
    u_apb.write(RegTWtrS, timing.t_wtr_s);
    u_apb.write(RegTWtrL, timing.t_wtr_l);
    u_apb.write(RegTRtw, timing.t_rtw);
    u_apb.write(RegTRtp, timing.t_rtp);
    u_apb.write(RegTWr, timing.t_wr);
    u_apb.write(RegTMod, timing.t_mod);
    u_apb.write(RegTMrd, timing.t_mrd);
    u_apb.write(RegTWlmrd, timing.t_wlmrd);
    u_apb.write(RegTWlo, timing.t_wlo);
    u_phy.u_rank.timing.t_refi = t_refi;
    u_phy.settle = SettleCycles;
    u_phy.capture_latency = CaptureLatency;
    dut.u_tb_checks.cmd_phase = 2'(CmdPhase);
    u_apb.write(RegSettle, SettleCycles);
    u_apb.write(RegCmdPhase, CmdPhase);
    u_apb.write(RegCaptureTimeout, 32);
    u_apb.write(RegIrqEnable, IrqJobMask | (32'd1 << IrqChecker) | (32'd1 << IrqPatchFallback) |
                              (32'd1 << IrqCaptureErr) | (32'd1 << IrqDfiErr));
    program_params((1 << NumLanes) - 1, TrainBursts, 0, NumTaps - 1);
    for (int k = ParamApply0; k < ParamApply0 + NumLanes; k++) u_apb.write(RegParam0 + 16'(4 * k), 0);
  endtask

  // The timing registers keep their DDR4-3200 reset values
  task automatic program_scheduler();
    logic [31:0] word;
    u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegId, word);
    if (word != 32'h4D43_5331) tb_fail($sformatf("scheduler ID 0x%08h", word));
    u_mcs_apb.wr(cpt_mcs_regmap_pkg::RegDfiTiming, (32'(rd_latency) << 16) | (32'(rd_latency - 2) << 8) |
                                                   32'(wr_delay));
    u_mcs_apb.wr(cpt_mcs_regmap_pkg::RegTim4, (32'd128 << 16) | 32'(t_refi));
    u_mcs_apb.wr(cpt_mcs_regmap_pkg::RegIrqEnable, McsErrorCauses);
    u_phy.wr_delay = wr_delay;
    u_phy.rden_delay = rd_latency - 2;
    u_phy.rd_latency = rd_latency;
    void'($value$plusargs("RD_PHASE_OFFSET=%d", u_phy.rd_phase_offset));
  endtask

  // Both resets together, released between clock edges
  task automatic apply_resets();
    cpt_rst_n = 1'b0;
    phy_rst_n = 1'b0;
    mcs_rst_n = 1'b0;
    wait_cycles(5);
    #(ClockPeriod / 4);
    phy_rst_n = 1'b1;
    cpt_rst_n = 1'b1;
    mcs_rst_n = 1'b1;
    wait_cycles(6);
    dut.u_tb_checks.enable = 1'b1;
    checks_on = 1'b1;
  endtask

  // Refresh books, kept by the accounting below
  bit          refresh_books = 1'b0;
  int unsigned mcs_refs = 0;
  int unsigned mcs_refs_all = 0;
  int unsigned cpt_refs = 0;
  int unsigned dram_ticks = 0;
  int unsigned tick_phase = 0;
  longint      unfrozen = 0;
  int          owed_max = -1000;
  int          owed_now = 0;
  int          owed_min = 1000;

  // ---------------------------------------------------------------------------
  // Windows at the ports
  // ---------------------------------------------------------------------------

  localparam int KindTraining = 0;
  localparam int KindTracking = 1;
  localparam int KindUpdate = 2;

  int unsigned requests[3] = '{0, 0, 0};
  int unsigned granted[3] = '{0, 0, 0};
  int unsigned withdrawn[3] = '{0, 0, 0};
  int unsigned longest[3] = '{0, 0, 0};
  int unsigned grant_wait_max[3] = '{0, 0, 0};
  int unsigned skips_met_refresh = 0;
  // Acknowledges that rose only in the cycle the request fell, which the PHY ignores
  int unsigned late_acks = 0;
  int unsigned training_after_init = 0;
  int unsigned port_errors = 0;
  longint      last_mcs_ref = -1000000;

  bit     mstr_req_q = 1'b0;
  bit     mstr_seen_ack = 1'b0;
  int     mstr_kind = 0;
  longint mstr_rise = 0;
  longint mstr_grant = 0;
  bit     upd_req_q = 1'b0;
  bit     upd_seen_ack = 1'b0;
  longint upd_rise = 0;
  longint upd_grant = 0;

  function automatic void port_fail(string msg);
    port_errors++;
    tb_fail(msg);
  endfunction

  function automatic bit scheduler_quiet();
    for (int p = 0; p < NumPhases; p++) if (mcs_cmd[p].cs_n !== 1'b1) return 1'b0;
    return wrdata_en === '0 && rddata_en === '0;
  endfunction

  always @(posedge clk) begin
    bit mreq;
    bit mack;
    bit ureq;
    bit uack;
    mreq = phymstr_req === 1'b1;
    mack = phymstr_ack === 1'b1;
    ureq = phyupd_req === 1'b1;
    uack = phyupd_ack === 1'b1;
    if (checks_on) begin
      // PHY-master
      if (mreq && !mstr_req_q) begin
        mstr_kind = (phymstr_type == 2'd3) ? KindTraining : KindTracking;
        mstr_rise = cycles;
        mstr_seen_ack = 1'b0;
        requests[mstr_kind]++;
      end
      if (mreq && mack && !mstr_seen_ack) begin
        mstr_seen_ack = 1'b1;
        mstr_grant = cycles;
        granted[mstr_kind]++;
        // No refresh owed at a training grant, with one tick of slack for the
        // phase of the bench's ticks against the scheduler's
        if (mstr_kind == KindTraining && refresh_books) training_after_init++;
        if (mstr_kind == KindTraining && refresh_books && owed_now > 1) begin
          port_fail($sformatf("training window granted with %0d refreshes owed", owed_now));
        end
        if (cycles - mstr_rise > grant_wait_max[mstr_kind]) grant_wait_max[mstr_kind] = int'(cycles - mstr_rise);
      end
      if (!mreq && mstr_req_q) begin
        if (mstr_seen_ack) begin
          if (cycles - mstr_grant > longest[mstr_kind]) longest[mstr_kind] = int'(cycles - mstr_grant);
        end else begin
          withdrawn[mstr_kind]++;
          if (mack) late_acks++;
          // A refresh in the request's span, or just ahead of it with tRFC still running
          if (last_mcs_ref >= mstr_rise - McsTRfc) skips_met_refresh++;
        end
      end
      if (mack && !mreq && !mstr_req_q) port_fail("phymstr acknowledge high with no request");

      // Update
      if (ureq && !upd_req_q) begin
        upd_rise = cycles;
        upd_seen_ack = 1'b0;
        requests[KindUpdate]++;
      end
      if (ureq && uack && !upd_seen_ack) begin
        upd_seen_ack = 1'b1;
        upd_grant = cycles;
        granted[KindUpdate]++;
        if (cycles - upd_rise > grant_wait_max[KindUpdate]) grant_wait_max[KindUpdate] = int'(cycles - upd_rise);
      end
      if (!ureq && upd_req_q) begin
        if (upd_seen_ack) begin
          if (cycles - upd_grant > longest[KindUpdate]) longest[KindUpdate] = int'(cycles - upd_grant);
        end else begin
          withdrawn[KindUpdate]++;
          if (uack) late_acks++;
        end
      end
      if (uack && !ureq && !upd_req_q) port_fail("phyupd acknowledge high with no request");

      if (mack && uack) port_fail("both acknowledges high");
      for (int p = 0; p < NumPhases; p++) begin
        if (mcs_cmd[p].cs_n === 1'b0 && mcs_cmd[p].cke !== 1'b1) port_fail($sformatf("scheduler command on phase %0d with cke low", p));
      end
      if ((mack || uack) && !scheduler_quiet()) begin
        port_fail("scheduler drives a command, write data or a read enable while it acknowledges a window");
      end
    end
    mstr_req_q = mreq;
    upd_req_q = ureq;
  end

  // Port trace between +TRACE_FROM and +TRACE_TO
  longint trace_from = -1;
  longint trace_to = -1;

  function automatic string phases_text(dfi_cmd_t [NumPhases-1:0] phases);
    string text = "";
    for (int p = 0; p < NumPhases; p++) begin
      ddr_op_t op;
      op = decode(phases[p]);
      if (op.cmd == CmdDes) continue;
      text = {text, $sformatf(" p%0d:%s b%0d a%05h", p, cmd_name(op.cmd), op.bank, phases[p].address)};
    end
    return {text, $sformatf(" cke%b%b%b%b rst%b%b%b%b", phases[3].cke, phases[2].cke, phases[1].cke, phases[0].cke,
                            phases[3].reset_n, phases[2].reset_n, phases[1].reset_n, phases[0].reset_n)};
  endfunction

  always @(posedge clk) begin
    if (cycles >= trace_from && cycles <= trace_to) begin
      $display("[trace] %0d mstr %b/%0d ack %b upd %b ack %b own %b wr %b rden %b rdv %b |%s",
               cycles, phymstr_req, phymstr_type, phymstr_ack, phyupd_req, phyupd_ack, block_owns, wrdata_en,
               rddata_en, rddata_valid, phases_text(phy_cmd));
    end
  end

  // ---------------------------------------------------------------------------
  // Refresh accounting
  // ---------------------------------------------------------------------------

  // The DRAM sees a tick every tREFI of real time from INIT_DONE, against
  // every REF on the bus from either block. The scheduler's own ticks stop
  // while a training acknowledge is high, which unfrozen counts.

  always @(posedge clk) begin
    for (int p = 0; p < NumPhases; p++) begin
      ddr_op_t op;
      op = decode(model_cmd[p]);
      if (op.cmd != CmdRef) continue;
      if (block_owns) begin
        if (refresh_books) cpt_refs++;
      end else begin
        mcs_refs_all++;
        last_mcs_ref = cycles;
        if (refresh_books) mcs_refs++;
      end
    end
    if (refresh_books) begin
      int owed;
      tick_phase++;
      if (tick_phase == t_refi) begin
        tick_phase = 0;
        dram_ticks++;
      end
      if (!(phymstr_ack === 1'b1 && phymstr_type == 2'd3)) unfrozen++;
      owed = int'(dram_ticks) - int'(mcs_refs + cpt_refs);
      owed_now = owed;
      if (owed > owed_max) owed_max = owed;
      if (owed < owed_min) owed_min = owed;
    end
  end

  // ---------------------------------------------------------------------------
  // Host traffic
  // ---------------------------------------------------------------------------

  // Rows from 1 up, so that no host burst shares a location with the training
  // row (row 0), and a small hot set for requests that meet in the queues
  localparam int unsigned TrafficRows = 4;
  localparam int unsigned TrafficCols = 32;
  localparam int unsigned HotCount = 16;

  bit          traffic_on = 1'b0;
  int unsigned traffic_depth = 24;
  int unsigned traffic_pct = 70;
  int unsigned hot_pct = 25;
  int unsigned read_pct = 50;
  int unsigned partial_pct = 40;
  cpt_mcs_pkg::addr_t hot_addr[HotCount];

  function automatic cpt_mcs_pkg::addr_t random_address();
    return cpt_mcs_dv_pkg::compose_address(4'($urandom), 17'(1 + $urandom_range(TrafficRows - 1)),
                                           7'($urandom_range(TrafficCols - 1)), 1'b0, 1'b0);
  endfunction

  function automatic int unsigned host_outstanding();
    return u_host.pending.size() + u_host.rd_owed.size() + u_host.wr_owed.size() + (u_host.current != null);
  endfunction

  task automatic traffic_loop();
    foreach (hot_addr[k]) hot_addr[k] = random_address();
    while (traffic_on) begin
      @(posedge clk);
      if (u_host.pending.size() == 0 && host_outstanding() < traffic_depth && $urandom_range(99) < traffic_pct) begin
        cpt_mcs_pkg::addr_t addr;
        addr = ($urandom_range(99) < hot_pct) ? hot_addr[$urandom_range(HotCount - 1)] : random_address();
        if ($urandom_range(99) < read_pct) begin
          u_host.read(addr);
        end else begin
          cpt_mcs_pkg::mask_t mask;
          mask = '1;
          if ($urandom_range(99) < partial_pct) begin
            mask = cpt_mcs_pkg::mask_t'({$urandom});
            if ($urandom_range(3) == 0) mask = cpt_mcs_dv_pkg::beat_bytes(8'($urandom));
          end
          u_host.write(addr, cpt_mcs_dv_pkg::random_data(), mask);
        end
      end
    end
  endtask

  task automatic start_traffic();
    traffic_on = 1'b1;
    fork
      traffic_loop();
    join_none
  endtask

  task automatic stop_traffic();
    traffic_on = 1'b0;
    wait_cycles(2);
    u_host.wait_idle(400000);
  endtask

  // ---------------------------------------------------------------------------
  // Catalpa-PTS firmware steps
  // ---------------------------------------------------------------------------

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  task automatic set_tracking(bit enable);
    logic [31:0] status;
    logic [31:0] causes;
    bit seen;
    u_apb.write(RegCtrl, enable ? 32'h2 : 32'h0);
    u_apb.write(RegCmd, JobTrack);
    wait_irq(4000, seen);
    u_apb.read(RegStatus, status);
    u_apb.read(RegIrqStatus, causes);
    if (!seen || status[15:0] != 16'((StateDone << 8) | JobTrack)) begin
      tb_fail($sformatf("tracking %s: interrupt %0s, STATUS 0x%08h", enable ? "on" : "off", seen ? "seen" : "not seen",
                        status));
    end
    if ((causes & IrqErrorMask) != 0) tb_fail($sformatf("IRQ_STATUS 0x%03h after command 6", causes));
    clear_irq(causes);
  endtask

  // Command, interrupt, then STATUS with WIN_HELD clear
  task automatic run_command(int unsigned job, longint bound, bit poll_pc, output int unsigned overlay_pcs,
                             output bit done);
    logic [31:0] status;
    logic [31:0] causes;
    longint start;
    bit seen = 1'b0;
    overlay_pcs = 0;
    u_apb.write(RegCmd, job);
    start = cycles;
    while (cycles - start < bound) begin
      if (poll_pc) begin
        u_apb.read(RegStatus, status);
        if (status[31:20] >= 12'h800) overlay_pcs++;
      end else begin
        wait_cycles(1);
      end
      if (irq === 1'b1) begin
        seen = 1'b1;
        break;
      end
    end
    done = 1'b0;
    if (!seen) begin
      tb_fail($sformatf("command %0d: no interrupt within %0d cycles", job, bound));
      return;
    end
    tb_note($sformatf("command %0d: interrupt after %0d cycles", job, cycles - start));
    u_apb.read(RegStatus, status);
    start = cycles;
    while (status[StatusWinHeld] && cycles - start < 4000) u_apb.read(RegStatus, status);
    u_apb.read(RegIrqStatus, causes);
    done = status[15:0] == 16'((StateDone << 8) | job) && !status[StatusHalted] && !status[StatusWinHeld];
    if (!done) tb_fail($sformatf("command %0d ended with STATUS 0x%08h, IRQ_STATUS 0x%03h", job, status, causes));
    if ((causes & IrqErrorMask) != 0) tb_fail($sformatf("command %0d: IRQ_STATUS 0x%03h", job, causes));
    clear_irq(causes);
  endtask

  // Settled codes against the PHY model's truth
  task automatic check_codes(string what, int tolerance);
    int worst = u_phy.deviation_now();
    tb_note($sformatf("%s: largest code deviation %0d taps", what, worst));
    if (worst > tolerance) begin
      for (int l = 0; l < NumLanes; l++) begin
        $display("[tb] lane %0d: WR_DQS %0d/%0d RD_GATE %0d/%0d", l, wr_dqs_dly[l], u_phy.true_wl_tap(l),
                 rd_gate_dly[l], u_phy.true_gate_center(l));
      end
      for (int b = 0; b < NumBits; b++) begin
        $display("[tb] bit %0d: RD_DQ %0d/%0d WR_DQ %0d/%0d", b, rd_dq_dly[b], u_phy.true_rd_center(b), wr_dq_dly[b],
                 u_phy.true_wr_center(b));
      end
      tb_fail($sformatf("%s: a code is %0d taps off its true center, tolerance %0d", what, worst, tolerance));
    end
  endtask

  // Full training in a training window that the scheduler grants
  task automatic initial_training(output logic [31:0] mr6);
    int unsigned overlay_pcs;
    bit done;
    run_command(JobFull, 2000000, 1'b0, overlay_pcs, done);
    mr6 = 32'(mr_values[6]);
    if (!done) return;
    check_codes("initial training", StaticTolerance);
    if (granted[KindTraining] != 1) tb_fail($sformatf("%0d training windows granted for full training", granted[KindTraining]));
    read_result(ResMr6, mr6);
    tb_note($sformatf("trained MR6 0x%04h, DRAM MR6 0x%04h", mr6[13:0], u_phy.u_rank.mr[6]));
    // Firmware keeps the trained MR6 for recovery and reinitialization
    u_apb.write(RegParam0 + 16'(4 * 6), mr6);
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler firmware steps
  // ---------------------------------------------------------------------------

  // DRAM initialization through the firmware queue, with the mode registers
  // that Catalpa-PTS restores, the trained MR6 among them
  task automatic scheduler_init(logic [31:0] mr6);
    for (int k = 0; k < 7; k++) u_mcs_apb.mode_value[k] = mr_values[k];
    u_mcs_apb.mode_value[6] = mr6[13:0];
    u_mcs_apb.init_dram(cpt_mcs_regmap_pkg::CtrlReset);
    refresh_books = 1'b1;
    tb_note("scheduler: INIT_DONE set");
    for (int k = 0; k < 7; k++) begin
      if (u_phy.u_rank.mr[k] != u_mcs_apb.mode_value[k]) begin
        tb_fail($sformatf("MR%0d = 0x%04h after initialization, written 0x%04h", k, u_phy.u_rank.mr[k],
                          u_mcs_apb.mode_value[k]));
      end
    end
    if (u_phy.u_rank.zq_long == 0) tb_fail("no ZQCL during initialization");
  endtask

  task automatic bringup(int unsigned clear_margin, output logic [31:0] mr6);
    apply_resets();
    program_catalpa();
    program_scheduler();
    u_phy.keep_clear_of_ends(int'(clear_margin));
    initial_training(mr6);
    scheduler_init(mr6);
  endtask

  // Wait until neither block requests a window
  task automatic wait_no_request();
    while (phymstr_req === 1'b1 || phyupd_req === 1'b1) wait_cycles(1);
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Patch
  // ---------------------------------------------------------------------------

  // Load, verify and swap a patch image, then run the leveling job it changes
  task automatic patch_and_level(string name);
    phex_t image;
    bit ok;
    bit seen;
    bit done;
    int unsigned overlay_pcs;
    logic [31:0] status;
    logic [31:0] causes;
    logic bank_before;
    load_phex(name, image, ok);
    if (!ok) return;
    if (phex_crc(image) != image[3]) tb_fail($sformatf("%s: image CRC 0x%08h, header 0x%08h", name, phex_crc(image), image[3]));
    u_apb.read(PatchStatus, status);
    bank_before = status[8];
    write_shadow(image);
    u_apb.write(PatchCtrl, 32'h4);
    u_apb.write(PatchCtrl, 32'h1);
    wait_irq_bits((32'd1 << IrqPatchVerified) | (32'd1 << IrqPatchRejected), 20000, causes, seen);
    if (!seen || !causes[IrqPatchVerified]) begin
      tb_fail($sformatf("%s: not verified, IRQ_STATUS 0x%03h", name, causes));
      return;
    end
    clear_irq(32'd1 << IrqPatchVerified);
    wait_irq_bits(32'd1 << IrqPatchSwapped, 100000, causes, seen);
    if (!seen) begin
      tb_fail($sformatf("%s: no swap", name));
      return;
    end
    clear_irq(32'd1 << IrqPatchSwapped);
    u_apb.read(PatchStatus, status);
    if (status[3:0] != PatchStateActive || status[8] == bank_before || !status[9]) begin
      tb_fail($sformatf("%s: PATCH_STATUS 0x%03h after the swap", name, status));
    end
    u_apb.check(PatchActiveVersion, image[0], '1, {name, ": PATCH_ACTIVE_VERSION"});
    tb_note($sformatf("%s: swapped in", name));

    run_command(JobWl, 400000, 1'b1, overlay_pcs, done);
    tb_note($sformatf("%s: leveling job, %0d STATUS reads showed an overlay PC", name, overlay_pcs));
    if (overlay_pcs == 0) tb_fail($sformatf("%s: the sequencer PC was never seen in the overlay", name));
    for (int l = 0; l < NumLanes; l++) begin
      if (abs_int(int'(wr_dqs_dly[l]) - u_phy.true_wl_tap(l)) > StaticTolerance) begin
        tb_fail($sformatf("%s: lane %0d WR_DQS %0d, true tap %0d", name, l, wr_dqs_dly[l], u_phy.true_wl_tap(l)));
      end
    end
    u_apb.read(PatchStatus, status);
    if (status[10] || status[3:0] != PatchStateActive) tb_fail($sformatf("%s: PATCH_STATUS 0x%03h after the job", name, status));
  endtask

  // ---------------------------------------------------------------------------
  // End-of-test checks and figures
  // ---------------------------------------------------------------------------

  function automatic int credit_value(logic [4:0] field);
    return int'($signed(field));
  endfunction

  task automatic check_catalpa();
    logic [31:0] word;
    for (int c = 1; c <= ErrClasses; c++) begin
      u_apb.read(RegErrCount0 + 16'(4 * c), word);
      if (word != 0) tb_fail($sformatf("Catalpa-PTS ERR_COUNT[%0d] = %0d", c, word));
    end
    u_apb.read(RegIrqStatus, word);
    if ((word & IrqErrorMask) != 0) tb_fail($sformatf("Catalpa-PTS IRQ_STATUS 0x%03h", word));
    u_apb.read(RegStatus, word);
    if (word[StatusHalted]) tb_fail("Catalpa-PTS sequencer halted");
    u_apb.read(RegWinCount, word);
    if (word[15:0] != 16'(granted[0] + granted[1] + granted[2])) begin
      tb_fail($sformatf("WIN_COUNT %0d, %0d windows granted at the ports", word[15:0], granted[0] + granted[1] + granted[2]));
    end
  endtask

  // Refresh registers read between two equal REF_TICKS values, so that no
  // tick falls between the reads
  task automatic check_scheduler();
    logic [31:0] ticks;
    logic [31:0] ticks_again;
    logic [31:0] refs;
    logic [31:0] status;
    logic [31:0] word;
    int credit;
    int expected_ticks;
    int unsigned refs_before;
    int unsigned refs_after;
    int unsigned tries = 0;
    do begin
      refs_before = mcs_refs_all;
      u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegRefTicks, ticks);
      u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegRefCount, refs);
      u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegStatus, status);
      u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegRefTicks, ticks_again);
      refs_after = mcs_refs_all;
      tries++;
    end while (ticks != ticks_again && tries < 4);
    credit = credit_value(status[28:24]);
    expected_ticks = int'(unfrozen / t_refi);
    tb_note($sformatf("scheduler: REF_TICKS %0d, REF_COUNT %0d, credit %0d; bench: %0d unfrozen ticks, %0d scheduler REF, %0d Catalpa-PTS REF, %0d DRAM ticks",
                      ticks, refs, credit, expected_ticks, mcs_refs, cpt_refs, dram_ticks));
    if (int'(ticks) - int'(refs) != credit) tb_fail($sformatf("REF_TICKS %0d - REF_COUNT %0d is not the credit %0d", ticks, refs, credit));
    if (refs < refs_before || refs > refs_after) begin
      tb_fail($sformatf("REF_COUNT %0d, between %0d and %0d REF seen from the scheduler", refs, refs_before, refs_after));
    end
    // A tick may fall on either side of each training window and of the INIT_DONE write
    if (abs_int(int'(ticks) - expected_ticks) > 1 + int'(training_after_init)) begin
      tb_fail($sformatf("REF_TICKS %0d, %0d expected", ticks, expected_ticks));
    end
    if (credit > OwedLimit || credit < -OwedLimit) tb_fail($sformatf("refresh credit %0d", credit));
    u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegRefLateCount, word);
    if (word != 0) tb_fail($sformatf("REF_LATE_COUNT %0d", word));
    u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegIrqStatus, word);
    if ((word & McsErrorCauses) != 0 && !host_errors_expected) tb_fail($sformatf("scheduler IRQ_STATUS 0x%03h", word));
    u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegWindows, word);
    if (late_acks != 0) tb_note($sformatf("%0d acknowledges rose in the cycle their request fell", late_acks));
    if (word < granted[0] + granted[1] + granted[2] || word > granted[0] + granted[1] + granted[2] + late_acks) begin
      tb_fail($sformatf("WINDOWS %0d, %0d windows granted at the ports and %0d late acknowledges", word,
                        granted[0] + granted[1] + granted[2], late_acks));
    end
    u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegReads, word);
    if (word != u_host.n_reads_sent) tb_fail($sformatf("READS %0d, %0d reads accepted", word, u_host.n_reads_sent));
    u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegWrites, word);
    if (word != u_host.n_writes_sent) tb_fail($sformatf("WRITES %0d, %0d writes accepted", word, u_host.n_writes_sent));
    if (!host_errors_expected) begin
      u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegCeCount, word);
      if (word != 0) tb_fail($sformatf("CE_COUNT %0d", word));
      u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegUeCount, word);
      if (word != 0) tb_fail($sformatf("UE_COUNT %0d", word));
      u_mcs_apb.rd(cpt_mcs_regmap_pkg::RegRdTimeouts, word);
      if (word != 0) tb_fail($sformatf("RD_TIMEOUTS %0d", word));
    end
  endtask

  task automatic check_data_path();
    u_host.report();
    u_host.final_check();
    $display("[tb] PHY: %0d controller writes, %0d reads; bits changed on the way: %0d written in %0d bursts, %0d read in %0d bursts; ZQCS %0d, ZQCL %0d",
             u_phy.host_writes, u_phy.host_reads, u_phy.host_wr_bits_bad, u_phy.host_wr_bursts_bad,
             u_phy.host_rd_bits_bad, u_phy.host_rd_bursts_bad, u_phy.u_rank.zq_short, u_phy.u_rank.zq_long);
    if (u_phy.dfi_errors != 0 || u_phy.window_errors != 0) tb_fail("DFI data errors in the PHY model");
    if (u_phy.host_writes == 0 || u_phy.host_reads == 0) tb_fail("no controller burst reached the PHY model");
    for (int s = 1; s < 5; s++) begin
      if (u_host.rsp_count[s] != 0) $display("[tb] %0d read responses with status %0d", u_host.rsp_count[s], s);
    end
  endtask

  task automatic report_windows();
    string names[3] = '{"training", "tracking", "update"};
    for (int k = 0; k < 3; k++) begin
      $display("[tb] %s windows: %0d requests, %0d granted, %0d withdrawn, longest %0d cycles, longest wait for the grant %0d",
               names[k], requests[k], granted[k], withdrawn[k], longest[k], grant_wait_max[k]);
    end
  endtask

  task automatic common_figures(bit drift);
    logic [31:0] skips;
    int worst = 0;
    report_windows();
    if (drift) begin
      for (int k = 0; k < 4; k++) begin
        $display("[tb] worst deviation %s", u_phy.worst_text(k));
        if (u_phy.worst[k] > worst) worst = u_phy.worst[k];
      end
      figure("worst_center_error", worst, TrackTolerance, "max");
    end
    figure("longest_update_window", longest[KindTracking], TrackWindowLimit, "below");
    figure("refresh_owed_max", owed_max, OwedLimit, "max");
    figure("refreshes", mcs_refs + cpt_refs, int'(dram_ticks) - OwedLimit, "min");
    $display("[tb] refreshes: %0d by the scheduler, %0d by Catalpa-PTS in its windows, %0d DRAM ticks, owed between %0d and %0d",
             mcs_refs, cpt_refs, dram_ticks, owed_min, owed_max);
    u_apb.read(RegTrackSkipCount, skips);
    figure("skipped_intervals", skips[15:0], withdrawn[KindTracking], "equal");
    $display("[tb] skipped tracking intervals: %0d withdrawn at the bound, %0d of them met a scheduler refresh",
             withdrawn[KindTracking], skips_met_refresh);
    figure("requests_checked", u_host.n_rsp + u_host.n_ack, u_host.n_sent, "equal");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  `include "test_integ.svh"

  initial begin
    cpt_rst_n <= 1'b0;
    phy_rst_n <= 1'b0;
    mcs_rst_n <= 1'b0;
    void'($value$plusargs("TEST=%s", test_name));
    seed = $urandom;
    void'($value$plusargs("SEED=%d", seed));
    if (!$value$plusargs("UCODE_DIR=%s", ucode_dir)) begin
      string candidates[4];
      candidates = '{"../../ucode", "../../../ucode", "build/ucode", "../build/ucode"};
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
    void'($value$plusargs("RD_LATENCY=%d", rd_latency));
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    u_phy.randomize_truth(seed, 0);
    $display("[tb] test %s seed %0d", test_name, seed);
    test_randstate = process::self().get_randstate();
    test_go = 1'b1;
    wait_cycles(1);
    if (test_claimed) wait (test_done);
    else tb_fail($sformatf("unknown test '%s'", test_name));
    finish_test();
  end

`define CPT_INTEG_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      process::self().set_randstate(test_randstate); \
      CALL; \
      test_done = 1'b1; \
    end \
  end

  `CPT_INTEG_TEST("smoke", test_smoke())
  `CPT_INTEG_TEST("drift", test_drift())
  `CPT_INTEG_TEST("mistrain", test_mistrain())

`undef CPT_INTEG_TEST

  always @(posedge clk) first_edge_seen <= 1'b1;

  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

endmodule
