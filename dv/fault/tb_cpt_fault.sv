// Fault-injection testbench of the sequencer and the control-flow checker.
// Each image first runs clean to record the words the checker sees, then once
// per upset, and an upset counts when the fetched path departs from that
// record. A third of the images run a patched job through the redirect CAM and
// an overlay bank. The bench stands in for the patch manager, so a
// control-flow error in patched code turns redirects off and the retried job
// is followed to its end on the ROM path.

module tb_cpt_fault;
  import cpt_pkg::*;
  import cpt_ucode_pkg::*;

  localparam int unsigned SlotWords = 512;
  localparam int unsigned PhexCamBase = 4;
  localparam int unsigned PhexImageBase = PhexCamBase + 2 * CamEntries;
  localparam int unsigned PhexWords = PhexImageBase + OvlWords;
  localparam int unsigned MaxPrograms = 64;
  localparam int unsigned MaxCycles = 1 << 16;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned TimeoutMargin = 32;
  localparam int unsigned RecoveryWindow = 12;
  localparam int unsigned LateWatch = 16384;
  localparam int unsigned RetryWatch = 16384;
  localparam int unsigned IdleHold = 16;
  localparam int unsigned DefaultWaitLimit = 2048;

  // Progress record of the ROM jobs
  localparam logic [ResAw-1:0] ProgressAddr = 8'hF0;
  localparam int unsigned CamBits = $bits(cam_result_t);

  // Fault sites: the target population first
  localparam int unsigned SitePc = 0;
  localparam int unsigned SiteStack = 1;
  localparam int unsigned SiteWord = 2;
  localparam int unsigned SiteOvlPc = 3;
  localparam int unsigned SiteOvlWord = 4;
  localparam int unsigned SiteCam = 5;
  localparam int unsigned SiteCamMiss = 6;
  localparam int unsigned NumTargetSites = 7;
  localparam int unsigned SiteSreg = 7;
  localparam int unsigned SiteLoop = 8;
  localparam int unsigned SiteReg = 9;
  localparam int unsigned SiteTimer = 10;
  localparam int unsigned NumSites = 11;

  // Next-PC candidates of the fetch stage, in the order of its CAM keys
  localparam int unsigned CandSeq = 0;
  localparam int unsigned CandTarget = 1;
  localparam int unsigned CandReturn = 2;
  localparam int unsigned CandVector = 3;

  // Image kinds
  localparam int unsigned KindRom = 0;
  localparam int unsigned KindRandom = 1;
  localparam int unsigned KindRomPatched = 2;
  localparam int unsigned KindRandomPatched = 3;
  localparam int unsigned NumImageKinds = 4;

  // Escape classes, by the first header or block-end word on the wrong path
  localparam int unsigned EscNoWord = 0;
  localparam int unsigned EscEntry = 1;
  localparam int unsigned EscCall = 2;
  localparam int unsigned EscWaitEvent = 3;
  localparam int unsigned EscRet = 4;
  localparam int unsigned EscOtherEnd = 5;
  localparam int unsigned EscHeader = 6;
  localparam int unsigned EscBody = 7;
  localparam int unsigned EscRedirectLost = 8;
  localparam int unsigned NumEscapes = 9;

  typedef struct {
    int unsigned cmd_first;
    int unsigned cmd_period;
    int unsigned tick_first;
    int unsigned tick_period;
    int unsigned refowed_period;
    int unsigned sweep_delay;
    int unsigned group_delay;
    int unsigned win_delay;
    bit          refuse_fourth;
    int unsigned ready_period;
    int unsigned ready_low;
    int unsigned rd_latency;
    logic [15:0] flag_seed;
    logic [3:0]  job;
    bit          track_enable;
    bit          lane_fail;
  } profile_t;

  typedef struct {
    int unsigned site;
    int unsigned cycle;
    int unsigned bit_index;
    int unsigned select;
  } fault_t;

  // Outcome of one injected run
  typedef struct {
    bit               diverged;
    bit               truncated;
    int unsigned      diverge_cycle;
    bit               detected;
    int unsigned      detect_cycle;
    err_class_e       detect_class;
    int unsigned      counted;
    bit               recovered;
    bit               held_at_injection;
    bit               sreg_expect;
    bit               sreg_masked;
    bit               struct_found;
    logic [WordW-1:0] struct_word;
    logic [PcW-1:0]   struct_pc;
    bit               ovl_before;
    bit               job_recorded;
    logic [7:0]       record_job;
    bit               job_ended;
    bit               fallback;
    bit               retry_done;
    logic [31:0]      retry_status;
    bit               retry_ovl;
    string            retry_note;
  } outcome_t;

  logic clk;
  logic rst_n = 1'b1;

  // ---------------------------------------------------------------------------
  // Sequencer, checker and redirect CAM
  // ---------------------------------------------------------------------------

  logic                                         rom_en;
  logic        [          RomAw-1:0]            rom_addr;
  logic        [          WordW-1:0]            rom_q;
  wire         [          WordW-1:0]            rom_data = rom_q;
  logic                                         ovl_en;
  logic        [          OvlAw-1:0]            ovl_addr;
  logic        [          WordW-1:0]            ovl_q;
  wire         [          WordW-1:0]            ovl_data = ovl_q;
  logic        [        NumCand-1:0][RomAw-1:0] cam_key;
  cam_result_t [        NumCand-1:0]            cam_lookup;
  wire         [NumCand*CamBits-1:0]            cam_bits = cam_lookup;
  logic                                         seq_safe;
  cfc_word_t                                    cfc_word;
  cfc_exec_t                                    cfc_exec;
  err_t                                         err;
  logic                                         chkpt;
  ureg_req_t                                    ureg_req;
  ureg_rsp_t                                    ureg_rsp;
  ureg_rsp_t                                    ureg_rsp_stub;
  ureg_rsp_t                                    ureg_rsp_cfc;
  phy_wr_t                                      phy_wr;
  logic                                         commit_arm;
  wb_wr_t                                       wb_wr;
  wb_rd_t                                       wb_rd;
  ureg_rsp_t                                    wb_rd_rsp;
  dce_req_t                                     dce_req;
  logic                                         dce_ready;
  win_req_t                                     win_req;
  win_done_t                                    win_done;
  logic                                         edge_start;
  sweep_mode_e                                  edge_mode;
  logic                                         track_start;
  logic        [      NumEvents-1:0]            events;
  grp_result_t                                  grp_result;
  logic                                         halted;
  logic        [            PcW-1:0]            seq_pc;
  logic                                         in_patched;
  cfc_stat_t                                    cfc_stat;
  cfc_cfg_t                                     cfc_cfg;

  logic                                         cam_rst_n = 1'b1;
  logic                                         cam_active;
  logic                                         redirect_en;
  logic                                         cam_wr_en;
  logic        [        CamIdxW-1:0]            cam_wr_index;
  logic                                         cam_wr_high;
  logic        [               31:0]            cam_wr_data;
  cam_entry_t  [     CamEntries-1:0]            cam_shadow;

  cpt_seq u_seq (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rom_en_o      (rom_en),
      .rom_addr_o    (rom_addr),
      .rom_data_i    (rom_data),
      .ovl_en_o      (ovl_en),
      .ovl_addr_o    (ovl_addr),
      .ovl_data_i    (ovl_data),
      .cam_key_o     (cam_key),
      .cam_result_i  (cam_bits),
      .swap_i        (1'b0),
      .safe_o        (seq_safe),
      .cfc_word_o    (cfc_word),
      .cfc_exec_o    (cfc_exec),
      .err_i         (err),
      .chkpt_i       (chkpt),
      .ureg_req_o    (ureg_req),
      .ureg_rsp_i    (ureg_rsp),
      .phy_wr_o      (phy_wr),
      .phy_wr_ready_i(1'b1),
      .commit_arm_o  (commit_arm),
      .wb_wr_o       (wb_wr),
      .wb_wr_ready_i (1'b1),
      .wb_rd_o       (wb_rd),
      .wb_rd_rsp_i   (wb_rd_rsp),
      .dce_req_o     (dce_req),
      .dce_ready_i   (dce_ready),
      .win_req_o     (win_req),
      .win_done_i    (win_done),
      .edge_start_o  (edge_start),
      .edge_mode_o   (edge_mode),
      .track_start_o (track_start),
      .events_i      (events),
      .grp_result_i  (grp_result),
      .halted_o      (halted),
      .pc_o          (seq_pc)
  );

  cpt_cfc #(
      .PatchEnable(1'b1)
  ) u_cfc (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfc_cfg),
      .word_i      (cfc_word),
      .exec_i      (cfc_exec),
      .cap_err_i   (1'b0),
      .dfi_err_i   (1'b0),
      .ref_err_i   (1'b0),
      .win_err_i   (1'b0),
      .abort_i     (1'b0),
      .err_o       (err),
      .chkpt_o     (chkpt),
      .in_patched_o(in_patched),
      .stat_o      (cfc_stat),
      .ureg_req_i  (ureg_req),
      .ureg_rsp_o  (ureg_rsp_cfc)
  );

  // The CAM keeps its own reset, so an image's entries survive the block
  // resets of its runs.
  cpt_patch_cam u_cam (
      .clk_i        (clk),
      .rst_ni       (cam_rst_n),
      .active_i     (cam_active),
      .redirect_en_i(redirect_en),
      .wr_en_i      (cam_wr_en),
      .wr_index_i   (cam_wr_index),
      .wr_high_i    (cam_wr_high),
      .wr_data_i    (cam_wr_data),
      .shadow_o     (cam_shadow),
      .key_i        (cam_key),
      .result_o     (cam_lookup)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Program memory: ROM and overlay ports, data one cycle after en
  // ---------------------------------------------------------------------------

  logic [WordW-1:0] rom_image[RomWords];
  logic [WordW-1:0] rom_file[RomWords];
  logic [WordW-1:0] ovl_image[OvlWords];
  logic [WordW-1:0] patch_words[PhexWords];
  logic [WordW-1:0] rom_patch_file[PhexWords];
  logic [WordW-1:0] program_file[MaxPrograms * SlotWords];
  logic [WordW-1:0] program_info[MaxPrograms + 1];
  logic [WordW-1:0] patch_file[MaxPrograms * PhexWords];
  logic [WordW-1:0] patch_info[MaxPrograms + 1];

  always_ff @(posedge clk) begin
    if (rom_en) rom_q <= rom_image[rom_addr];
    if (ovl_en) ovl_q <= ovl_image[ovl_addr];
  end

  // ---------------------------------------------------------------------------
  // Patch manager model
  // ---------------------------------------------------------------------------

  // A patched run starts with redirects on, as after a swap. A control-flow
  // error while the checker flags patched code turns them off for good.
  bit patched_run;

  always @(posedge clk) begin
    if (rst_n && err.valid && in_patched && is_cf_fault(err.cls)) redirect_en <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Result RAM model: checkpoints commit, errors drop
  // ---------------------------------------------------------------------------

  logic        [     31:0] res_ram     [ResWords];
  bit                      res_written [ResWords];
  wb_kind_e                pend_kind   [       $];
  logic        [ResAw-1:0] pend_addr   [       $];
  logic        [     31:0] pend_data   [       $];
  logic        [     31:0] last_status;
  int unsigned             rd_timer;
  profile_t                prof;

  // Youngest uncommitted write first, then the RAM. Words no run has
  // written read as a fixed pattern.
  function automatic logic [31:0] result_read(logic [ResAw-1:0] addr);
    for (int k = pend_addr.size() - 1; k >= 0; k--) begin
      if (pend_kind[k] == WbRam && pend_addr[k] == addr) return pend_data[k];
    end
    if (res_written[addr]) return res_ram[addr];
    return {16'hFA17, 16'(addr)};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_timer  <= 0;
      wb_rd_rsp <= '0;
      pend_kind.delete();
      pend_addr.delete();
      pend_data.delete();
    end else begin
      // Reads: one in flight, answered after a fixed latency
      wb_rd_rsp <= '0;
      if (rd_timer > 0) begin
        rd_timer <= rd_timer - 1;
        if (rd_timer == 1) wb_rd_rsp <= '{valid: 1'b1, rdata: result_read(wb_rd.addr)};
      end else if (wb_rd.valid && !wb_rd_rsp.valid) begin
        rd_timer <= prof.rd_latency;
      end

      // An error drops every uncommitted write, this cycle's included, and a
      // checkpoint commits them all, as the write buffer does
      if (wb_wr.valid && !err.valid && wb_wr.kind != WbIrq) begin
        pend_kind.push_back(wb_wr.kind);
        pend_addr.push_back(wb_wr.addr);
        pend_data.push_back(wb_wr.data);
      end
      if (err.valid) begin
        pend_kind.delete();
        pend_addr.delete();
        pend_data.delete();
        rd_timer <= 0;
      end else if (chkpt) begin
        foreach (pend_addr[k]) begin
          if (pend_kind[k] == WbStatus) begin
            last_status = pend_data[k];
          end else begin
            res_ram[pend_addr[k]] = pend_data[k];
            res_written[pend_addr[k]] = 1'b1;
          end
        end
        pend_kind.delete();
        pend_addr.delete();
        pend_data.delete();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stubs of the other units, all counted from the end of reset
  // ---------------------------------------------------------------------------

  int unsigned        cycle_count;
  int unsigned        win_count;
  int unsigned        win_timer;
  int unsigned        sweep_timer;
  int unsigned        group_timer;
  logic        [15:0] flag_lfsr;
  logic               ev_cmd;
  logic               ev_tick;
  logic               ev_refowed;
  logic               ev_sweep;
  logic               ev_group;

  function automatic bit on_schedule(int unsigned now, int unsigned first, int unsigned period);
    if (first == 0 || now < first) return 1'b0;
    if (period == 0) return now == first;
    return (now - first) % period == 0;
  endfunction

  // Fixed unit register data: enough for every ROM job to run to its end
  function automatic logic [31:0] unit_data(uaddr_t addr);
    logic [11:0] index;
    index = addr.index;
    case (addr.space)
      SpaceRegs: begin
        if (index == RegsIdxCmd) return 32'(prof.job);
        if (index == RegsIdxRetryLimit) return 32'd3;
        if (index == RegsIdxErrLimit) return 32'd4;
        if (index == RegsIdxTrackCfg) return {16'd64, 8'd4, 4'd2, 3'd0, prof.track_enable};
        case (index)
          12'd1: return 32'h0301;
          12'd3: return 32'h0000;
          12'd6: return 32'h0818;
          12'd7: return 32'h1F;
          12'd8: return 32'd4;
          12'd9: return 32'h3F00;
          12'd11, 12'd12, 12'd13, 12'd14, 12'd15: return prof.job == 4'd7 ? 32'h8015_0A0C : 32'h0;
          default: return {20'h0, index};
        endcase
      end
      SpaceDce: begin
        if (index == DceIdxWinKind) return 32'(WinNone);
        return 32'h0;
      end
      SpaceEdge: begin
        if (index >= EdgeIdxLane0 && index < EdgeIdxLane0 + 12'd5) begin
          if (prof.lane_fail && index == EdgeIdxLane0 + 12'd2) return 32'd20;
          return 32'h0000_0200 | (32'(index[2:0]) + 32'd17);
        end
        if (index >= EdgeIdxVrefLane0 && index < EdgeIdxVrefLane0 + 12'd5) return 32'h0001_1422;
        if (index >= EdgeIdxBit0 && index < EdgeIdxBit0 + 12'd40) return 32'h0004_2A0A;
        if (index >= EdgeIdxVrefBit0 && index < EdgeIdxVrefBit0 + 12'd40) return 32'h0004_2A0A;
        return 32'h0;
      end
      SpacePhy: return 32'd12;
      SpacePat: return {20'h0, index};
      default:  return 32'h0;
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      win_count <= 0;
      win_timer <= 0;
      sweep_timer <= 0;
      group_timer <= 0;
      flag_lfsr <= prof.flag_seed | 16'h1;
      ev_cmd <= 1'b0;
      ev_tick <= 1'b0;
      ev_refowed <= 1'b0;
      ev_sweep <= 1'b0;
      ev_group <= 1'b0;
      win_done <= '0;
      grp_result <= '0;
      ureg_rsp_stub <= '0;
      dce_ready <= 1'b1;
    end else begin
      cycle_count <= cycle_count + 1;
      ev_cmd <= on_schedule(cycle_count + 1, prof.cmd_first, prof.cmd_period);
      ev_tick <= on_schedule(cycle_count + 1, prof.tick_first, prof.tick_period);
      ev_refowed <= on_schedule(cycle_count + 1, prof.refowed_period, prof.refowed_period);
      dce_ready <= prof.ready_period == 0 || ((cycle_count + 1) % prof.ready_period) >= prof.ready_low;

      // Unit register reads answer in the next cycle
      ureg_rsp_stub <= '0;
      if (ureg_req.valid && !ureg_req.write &&
          !(ureg_req.addr.space inside {SpaceSeq, SpaceCfc})) begin
        ureg_rsp_stub <= '{valid: 1'b1, rdata: unit_data(ureg_req.addr)};
      end

      // Window, sweep and group completions after fixed delays
      win_done <= '0;
      if (win_timer == 1) begin
        win_done <= '{valid: 1'b1, granted: !(prof.refuse_fourth && win_count % 4 == 0)};
      end
      win_timer <= win_timer > 0 ? win_timer - 1 : 0;
      if (win_req.valid) begin
        win_timer <= prof.win_delay;
        win_count <= win_count + 1;
      end

      ev_sweep <= sweep_timer == 1;
      sweep_timer <= sweep_timer > 0 ? sweep_timer - 1 : 0;
      if (edge_start || track_start) sweep_timer <= prof.sweep_delay;

      ev_group   <= group_timer == 1;
      grp_result <= '0;
      if (group_timer == 1) begin
        grp_result.valid <= 1'b1;
        grp_result.all_pass <= flag_lfsr[0];
        grp_result.any_pass <= flag_lfsr[0] | flag_lfsr[1];
        grp_result.bit_pass <= {MaxBits{flag_lfsr[1]}};
        grp_result.lane_pass <= {MaxLanes{flag_lfsr[0]}};
        flag_lfsr <= {
          flag_lfsr[14:0], flag_lfsr[15] ^ flag_lfsr[13] ^ flag_lfsr[12] ^ flag_lfsr[10]
        };
      end
      group_timer <= group_timer > 0 ? group_timer - 1 : 0;
      if (dce_req.valid && dce_ready &&
          dce_req.op inside {DceGrpRd, DceGrpWr, DceGrpMpr, DceGrpLvl}) begin
        group_timer <= prof.group_delay;
      end

      // An error withdraws what the units had in flight
      if (err.valid) begin
        win_timer   <= 0;
        sweep_timer <= 0;
        group_timer <= 0;
      end
    end
  end

  always_comb begin
    events = '0;
    events[EvCmd] = ev_cmd;
    events[EvTick] = ev_tick;
    events[EvSweep] = ev_sweep;
    events[EvGroup] = ev_group;
    events[EvRefOwed] = ev_refowed;
    ureg_rsp.valid = ureg_rsp_stub.valid | ureg_rsp_cfc.valid;
    ureg_rsp.rdata = ureg_rsp_stub.rdata | ureg_rsp_cfc.rdata;
  end

  // ---------------------------------------------------------------------------
  // Random numbers of the campaign, independent of the simulator
  // ---------------------------------------------------------------------------

  logic [31:0] rng_state;

  function automatic int unsigned draw(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return range == 0 ? 0 : rng_state % range;
  endfunction

  function automatic int unsigned draw_between(int unsigned low, int unsigned high);
    return low + draw(high - low + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Golden trace: every word handed to the checker, and per-cycle state
  // ---------------------------------------------------------------------------

  logic        [   PcW-1:0] gold_pc          [MaxCycles];
  logic        [ WordW-1:0] gold_word        [MaxCycles];
  int unsigned              gold_cycle       [MaxCycles];
  logic        [DepthW-1:0] gold_depth       [MaxCycles];
  int unsigned              gold_words;
  int unsigned              gold_end;
  logic        [      31:0] gold_status;
  bit                       gold_ovl_fetched;
  int unsigned              timeout_bound;
  int unsigned              wait_limit;
  bit                       is_rom_image;
  int unsigned              image_kind;
  string                    image_name;

  // Cycles of the clean run at which a site holds something to upset
  int unsigned              cycles_live      [        $];
  int unsigned              cycles_ovl_pc    [        $];
  int unsigned              cycles_ovl_word  [        $];
  int unsigned              cycles_cam       [        $];
  int unsigned              cycles_cam_cand  [        $];
  int unsigned              cycles_miss      [        $];
  int unsigned              cycles_miss_cand [        $];
  int unsigned              cycles_timer     [        $];

  // Errors and failures found by the checks of the testbench
  int unsigned              check_failures;
  int unsigned              injection_index;
  int unsigned              trace_index;

  // Failures are printed as they come and raised once at the end, so that
  // every simulator prints the whole table first.
  task automatic fail(string text);
    check_failures++;
    $display("[fault] FAIL: %s", text);
  endtask

  function automatic bit idle_wait(logic [PcW-1:0] pc);
    return (pc >= RomIdle && pc < RomIdleCmd) || (pc >= RomIdleTrack && pc < RomIdleTrack + 12'd4);
  endfunction

  function automatic bit in_overlay(logic [PcW-1:0] pc);
    return pc >= OvlBase && pc <= OvlLimit;
  endfunction

  // Longest block of an overlay image in cycles: body length plus the headers
  function automatic int unsigned image_longest();
    int unsigned longest;
    insn_t insn;
    longest = 0;
    for (int unsigned k = 0; k < patch_words[2] && k < OvlWords; k++) begin
      insn = insn_t'(patch_words[PhexImageBase+k]);
      if (insn.opcode == OpSigS && 32'(insn.operand[25:16]) + 3 > longest) begin
        longest = 32'(insn.operand[25:16]) + 3;
      end
    end
    return longest;
  endfunction

  // Writes the CAM words of the patch into the shadow bank, then makes it the
  // active one. The block stays in reset meanwhile.
  task automatic load_cam();
    rst_n = 1'b0;
    @(negedge clk);
    cam_active = 1'b0;
    @(negedge clk);
    for (int unsigned w = 0; w < 2 * CamEntries; w++) begin
      cam_wr_en = 1'b1;
      cam_wr_index = CamIdxW'(w / 2);
      cam_wr_high = w[0];
      cam_wr_data = patch_words[PhexCamBase+w];
      @(negedge clk);
    end
    cam_wr_en = 1'b0;
    @(negedge clk);
    cam_active = 1'b1;
    @(negedge clk);
  endtask

  task automatic load_image(int unsigned kind, int unsigned index);
    image_kind   = kind;
    is_rom_image = kind == KindRom || kind == KindRomPatched;
    patched_run  = kind == KindRomPatched || kind == KindRandomPatched;
    if (is_rom_image) begin
      for (int a = 0; a < RomWords; a++) rom_image[a] = rom_file[a];
      timeout_bound = LongestBlock + TimeoutMargin;
      image_name = "rom";
    end else begin
      for (int a = 0; a < RomWords; a++) begin
        rom_image[a] = a < SlotWords ? program_file[index*SlotWords+a] : '0;
      end
      timeout_bound = program_info[index+1] + TimeoutMargin;
      image_name = $sformatf("prog_%03d", index);
    end
    for (int a = 0; a < OvlWords; a++) ovl_image[a] = '0;
    if (!patched_run) return;

    if (kind == KindRomPatched) begin
      for (int w = 0; w < PhexWords; w++) patch_words[w] = rom_patch_file[w];
      image_name = "rom+patch";
      if (image_longest() + TimeoutMargin > timeout_bound)
        timeout_bound = image_longest() + TimeoutMargin;
    end else begin
      for (int w = 0; w < PhexWords; w++) patch_words[w] = patch_file[index*PhexWords+w];
      image_name = $sformatf("prog_%03d+patch", index);
      if (patch_info[index+1] + TimeoutMargin > timeout_bound) begin
        timeout_bound = patch_info[index+1] + TimeoutMargin;
      end
    end
    for (int a = 0; a < OvlWords; a++) ovl_image[a] = patch_words[PhexImageBase+a];
    load_cam();
  endtask

  task automatic start_run(profile_t run_profile);
    rst_n = 1'b0;
    prof = run_profile;
    redirect_en = patched_run;
    last_status = '0;
    for (int a = 0; a < ResWords; a++) res_written[a] = 1'b0;
    cfc_cfg = '{
        timeout: TimeoutW'(timeout_bound),
        wait_limit: WaitW'(wait_limit),
        retry_limit: 8'd3,
        err_limit: 8'd4
    };
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The candidate that the fetch register takes at the next edge, or
  // NumCand when it holds
  function automatic int unsigned fetch_candidate();
    if (u_seq.u_fetch.vector_i) return CandVector;
    if (u_seq.u_fetch.halt_i) return NumCand;
    if (u_seq.u_fetch.redirect_i) return u_seq.u_fetch.redirect_ret_i ? CandReturn : CandTarget;
    if (u_seq.u_fetch.refetch_i || u_seq.u_fetch.accept) return CandSeq;
    return NumCand;
  endfunction

  // Clean run: records the trace and checks that the program finishes without error
  task automatic golden_run(profile_t run_profile, output bit ok);
    bit          finished;
    bit          started;
    int unsigned taken;
    start_run(run_profile);
    started = 1'b0;
    gold_words = 0;
    gold_ovl_fetched = 1'b0;
    finished = 1'b0;
    ok = 1'b1;
    cycles_ovl_pc.delete();
    cycles_ovl_word.delete();
    cycles_cam.delete();
    cycles_cam_cand.delete();
    cycles_miss.delete();
    cycles_miss_cand.delete();
    cycles_timer.delete();
    for (int unsigned c = 0; c < MaxCycles; c++) begin
      @(negedge clk);
      #2;
      gold_depth[c] = cfc_exec.depth;
      if (cfc_word.valid) begin
        gold_pc[gold_words] = cfc_word.pc;
        gold_word[gold_words] = cfc_word.word;
        gold_cycle[gold_words] = c;
        gold_words++;
        if (in_overlay(cfc_word.pc)) gold_ovl_fetched = 1'b1;
      end
      if (!finished && c > 0) begin
        if (in_overlay(u_seq.u_fetch.fetch_pc_q)) cycles_ovl_pc.push_back(c);
        if (ovl_en) cycles_ovl_word.push_back(c + 1);
        taken = fetch_candidate();
        if (patched_run && taken < NumCand && !in_overlay(u_seq.u_fetch.cand[taken])) begin
          if (cam_lookup[taken].hit) begin
            cycles_cam.push_back(c);
            cycles_cam_cand.push_back(taken);
          end else begin
            cycles_miss.push_back(c);
            cycles_miss_cand.push_back(taken);
          end
        end
        if (u_seq.u_exec.timer_q != '0) cycles_timer.push_back(c);
      end
      if (err.valid) begin
        fail($sformatf(
             "clean run of %s (job %0d) raised class %s at cycle %0d, pc %03h",
             image_name,
             run_profile.job,
             class_label(
                 err.cls
             ),
             c,
             cfc_exec.pc
             ));
        ok = 1'b0;
        gold_end = c;
        return;
      end
      if (cfc_word.valid && cfc_word.pc == (run_profile.track_enable ? RomJobTrack : RomDispatchJob)) begin
        started = 1'b1;
      end
      if (!finished && (is_rom_image ? (cfc_exec.wait_begin && idle_wait(
              cfc_exec.pc
          ) && started) : halted)) begin
        finished = 1'b1;
        gold_end = c + 8;
      end
      if (finished && c >= gold_end) begin
        gold_status = last_status;
        if (patched_run && !gold_ovl_fetched) begin
          fail($sformatf(
               "clean run of %s (job %0d) never fetched from the overlay",
               image_name,
               run_profile.job
               ));
          ok = 1'b0;
        end
        return;
      end
    end
    fail($sformatf(
         "clean run of %s (job %0d) did not finish in %0d cycles",
         image_name,
         run_profile.job,
         MaxCycles
         ));
    ok = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Injection: force the flipped value, release it before the next clock edge
  // ---------------------------------------------------------------------------

  logic [            PcW-1:0] forced_pc;
  logic [  CallDepth*PcW-1:0] forced_stack;
  logic [           SigW-1:0] forced_sreg;
  logic [          WordW-1:0] forced_word;
  logic [NumCand*CamBits-1:0] forced_cam;
  logic [ NumLoops*LoopW-1:0] forced_loops;
  logic [     NumRegs*32-1:0] forced_regs;
  logic [         TimerW-1:0] forced_timer;

  // Registers keep the forced value after the release until their next
  // update, so a force of 1 ns in the second half of a cycle is one upset.
  // The memory data and the CAM result are nets and are held through the
  // next rising edge instead.
  task automatic inject(fault_t fault);
    case (fault.site)
      SitePc, SiteOvlPc: begin
        forced_pc = u_seq.u_fetch.fetch_pc_q ^ (PcW'(1) << fault.bit_index);
        force u_seq.u_fetch.fetch_pc_q = forced_pc;
        #1;
        release u_seq.u_fetch.fetch_pc_q;
      end
      SiteStack: begin
        forced_stack = u_seq.u_exec.u_stack.entries_q ^ ((CallDepth * PcW)'(1) << fault.bit_index);
        force u_seq.u_exec.u_stack.entries_q = forced_stack;
        #1;
        release u_seq.u_exec.u_stack.entries_q;
      end
      SiteSreg: begin
        forced_sreg = u_cfc.u_sig.sreg_q ^ (SigW'(1) << fault.bit_index);
        force u_cfc.u_sig.sreg_q = forced_sreg;
        #1;
        release u_cfc.u_sig.sreg_q;
      end
      SiteLoop: begin
        forced_loops = u_seq.u_exec.loops_q ^ ((NumLoops * LoopW)'(1) << fault.bit_index);
        force u_seq.u_exec.loops_q = forced_loops;
        #1;
        release u_seq.u_exec.loops_q;
      end
      SiteReg: begin
        forced_regs = u_seq.u_rf.regs_q ^ ((NumRegs * 32)'(1) << fault.bit_index);
        force u_seq.u_rf.regs_q = forced_regs;
        #1;
        release u_seq.u_rf.regs_q;
      end
      SiteTimer: begin
        forced_timer = u_seq.u_exec.timer_q ^ (TimerW'(1) << fault.bit_index);
        force u_seq.u_exec.timer_q = forced_timer;
        #1;
        release u_seq.u_exec.timer_q;
      end
      SiteCam, SiteCamMiss: begin
        forced_cam = cam_bits ^ ((NumCand * CamBits)'(1) << (fault.select * CamBits + fault.bit_index));
        force cam_bits = forced_cam;
        #6;
        release cam_bits;
      end
      SiteOvlWord: begin
        forced_word = ovl_q ^ (WordW'(1) << fault.bit_index);
        force ovl_data = forced_word;
        #6;
        release ovl_data;
      end
      default: begin
        forced_word = rom_q ^ (WordW'(1) << fault.bit_index);
        force rom_data = forced_word;
        #6;
        release rom_data;
      end
    endcase
  endtask

  task automatic injected_run(profile_t run_profile, fault_t fault, output outcome_t out);
    int unsigned handed;
    int unsigned limit;
    int unsigned vector_cycle;
    bit          vector_seen;
    bit          following;
    bit          sreg_decided;
    int unsigned idle_cycles;
    out = '{
        diverged: 1'b0,
        truncated: 1'b0,
        diverge_cycle: 0,
        detected: 1'b0,
        detect_cycle: 0,
        detect_class: ErrNone,
        counted: 0,
        recovered: 1'b0,
        held_at_injection: 1'b0,
        sreg_expect: 1'b0,
        sreg_masked: 1'b0,
        struct_found: 1'b0,
        struct_word: '0,
        struct_pc: '0,
        ovl_before: 1'b0,
        job_recorded: 1'b0,
        record_job: '0,
        job_ended: 1'b0,
        fallback: 1'b0,
        retry_done: 1'b0,
        retry_status: '0,
        retry_ovl: 1'b0,
        retry_note: ""
    };
    handed = 0;
    vector_seen = 1'b0;
    following = 1'b0;
    sreg_decided = 1'b0;
    vector_cycle = 0;
    idle_cycles = 0;
    limit = gold_end + timeout_bound + TimeoutMargin;
    start_run(run_profile);
    for (int unsigned c = 0; c < MaxCycles; c++) begin
      @(negedge clk);
      if (c == fault.cycle) begin
        out.held_at_injection = cfc_exec.waiting | cfc_exec.stall;
        fork
          inject(fault);
        join_none
      end
      #2;
      if (injection_index == trace_index && c + 4 >= fault.cycle) begin
        $display("%s",
                 $sformatf(
                     {"[trace] %0d: word %0d pc %03h %08h | gold pc %03h %08h | exec pc %03h ",
                      "call %0d ret %0d vec %0d wait %0d stall %0d depth %0d | sreg %04h | ",
                      "redirect %0d patched %0d | err %0d %s"}, c, cfc_word.valid, cfc_word.pc,
                       cfc_word.word, gold_pc[handed], gold_word[handed], cfc_exec.pc,
                       cfc_exec.call, cfc_exec.ret, cfc_exec.vector, cfc_exec.waiting,
                       cfc_exec.stall, cfc_exec.depth, u_cfc.u_sig.sreg_q, redirect_en, in_patched,
                       err.valid, class_label(err.cls)));
      end

      // The retried job after recovery from a patched run
      if (following) begin
        if (err.valid) begin
          out.retry_note = $sformatf("second error %s at cycle %0d", class_label(err.cls), c);
          return;
        end
        if (cfc_word.valid && in_overlay(cfc_word.pc)) out.retry_ovl = 1'b1;
        // The ROM job has ended once the idle wait holds with no command pending
        idle_cycles = cfc_exec.waiting && idle_wait(cfc_exec.pc) ? idle_cycles + 1 : 0;
        if (is_rom_image ? idle_cycles >= IdleHold : halted) begin
          out.retry_done   = 1'b1;
          out.retry_status = last_status;
          return;
        end
        if (c > vector_cycle + RetryWatch) begin
          out.retry_note = $sformatf("no end within %0d cycles of the vector", RetryWatch);
          return;
        end
        continue;
      end

      // The first word that differs from the golden sequence, and the first
      // header or block end on the wrong path
      if (cfc_word.valid && !out.detected) begin
        if (!out.diverged && (handed >= gold_words || cfc_word.pc != gold_pc[handed] ||
                              cfc_word.word != gold_word[handed])) begin
          out.diverged = 1'b1;
          out.diverge_cycle = c;
        end
        if (out.diverged && !out.struct_found && word_kind(cfc_word.word) != KindBody) begin
          out.struct_found = 1'b1;
          out.struct_word = cfc_word.word;
          out.struct_pc = cfc_word.pc;
        end
        handed++;
      end

      // Latency as the checker's timer counts it, without waiting and stalled cycles
      if (out.diverged && !out.detected && !(cfc_exec.waiting | cfc_exec.stall)) out.counted++;

      // Signature register: the next block entry decides whether the flip is read
      if (fault.site == SiteSreg && c >= fault.cycle && !sreg_decided && !out.detected) begin
        if (cfc_word.valid && word_kind(cfc_word.word) == KindSigD || cfc_exec.call) begin
          sreg_decided = 1'b1;
          out.sreg_expect = 1'b1;
        end else if (cfc_word.valid && word_kind(
                cfc_word.word
            ) == KindSigS || cfc_exec.ret || cfc_exec.vector || halted) begin
          sreg_decided = 1'b1;
          out.sreg_masked = 1'b1;
        end
      end

      if (err.valid && !out.detected) begin
        out.detected = 1'b1;
        out.detect_cycle = c;
        out.detect_class = err.cls;
        out.job_recorded = !is_rom_image || (res_written[ProgressAddr] && res_ram[ProgressAddr][7:0] != '0);
        out.record_job = res_written[ProgressAddr] ? res_ram[ProgressAddr][7:0] : '0;
        // A hang that hands no wrong word departs where the golden run handed its next one
        if (!out.diverged && handed < gold_words && gold_cycle[handed] < c) begin
          out.diverged = 1'b1;
          out.truncated = 1'b1;
          out.diverge_cycle = gold_cycle[handed];
        end
      end

      // Overlay words and job ends before the error decide the fallback
      if (!out.detected) begin
        if (cfc_word.valid && in_overlay(cfc_word.pc)) out.ovl_before = 1'b1;
        if (cfc_exec.job_end) out.job_ended = 1'b1;
      end

      // After an error the sequencer must enter the recovery vector
      if (out.detected) begin
        if (c == out.detect_cycle + 1) out.fallback = patched_run && !redirect_en;
        if (cfc_exec.vector && !vector_seen) begin
          vector_seen  = 1'b1;
          vector_cycle = c;
        end
        if (vector_seen && cfc_word.valid) begin
          out.recovered = cfc_word.pc == RecoveryVector;
          if (!patched_run || !out.recovered) return;
          following = 1'b1;
          continue;
        end
        if (c > out.detect_cycle + RecoveryWindow) return;
      end
      // An altered run is watched longer, to tell a late detection from none
      if (out.diverged && !out.detected && limit < out.diverge_cycle + LateWatch) begin
        limit = out.diverge_cycle + LateWatch;
      end
      if (!out.detected && c >= limit) begin
        if (!out.diverged && handed < gold_words) begin
          out.diverged = 1'b1;
          out.truncated = 1'b1;
          out.diverge_cycle = gold_cycle[handed];
        end
        return;
      end
    end
    if (following) out.retry_note = "run out of cycles";
  endtask

  // ---------------------------------------------------------------------------
  // Stub schedules
  // ---------------------------------------------------------------------------

  function automatic profile_t make_profile(bit rom, logic [3:0] job);
    profile_t p;
    p.cmd_first = draw_between(8, 40);
    p.cmd_period = rom ? 0 : draw_between(60, 400);
    p.tick_first = rom ? 0 : draw_between(20, 200);
    p.tick_period = rom ? 0 : draw_between(50, 300);
    p.refowed_period = draw(4) == 0 ? draw_between(300, 2000) : 0;
    p.sweep_delay = draw_between(4, 60);
    p.group_delay = draw_between(2, 30);
    p.win_delay = draw_between(1, 40);
    p.refuse_fourth = draw(3) == 0;
    p.ready_period = draw(3) == 0 ? 0 : draw_between(2, 9);
    p.ready_low = p.ready_period == 0 ? 0 : draw_between(1, p.ready_period - 1);
    p.rd_latency = draw_between(1, 6);
    p.flag_seed = 16'(draw(1 << 16));
    p.job = job;
    p.track_enable = 1'b0;
    p.lane_fail = draw(4) == 0;
    // Tracking: command 6 enables it, then one tick runs a tracking pass
    if (rom && job == 4'd6) begin
      p.track_enable = 1'b1;
      p.tick_first   = p.cmd_first + draw_between(200, 400);
    end
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Campaign bookkeeping
  // ---------------------------------------------------------------------------

  int unsigned n_injected[NumSites][NumImageKinds];
  int unsigned n_held[NumSites][NumImageKinds];
  int unsigned n_altered[NumSites][NumImageKinds];
  int unsigned n_detected[NumSites][NumImageKinds];
  int unsigned n_late[NumSites][NumImageKinds];
  int unsigned n_missed[NumSites][NumImageKinds];
  int unsigned n_no_diverge_err[NumSites][NumImageKinds];
  int unsigned n_sreg_masked;
  int unsigned n_sreg_none;
  int unsigned worst_wall[NumSites][NumImageKinds];
  int unsigned worst_bound[NumSites][NumImageKinds];
  int unsigned class_count[NumSites][NumErrClasses];
  int unsigned esc_missed[NumSites][NumEscapes];
  int unsigned esc_late[NumSites][NumEscapes];
  int unsigned n_fallback;
  int unsigned n_kept_patch;
  int unsigned n_retry_rom;
  int unsigned n_retry_patched;
  int unsigned n_unrecorded;
  int unsigned n_record_bad;
  int unsigned n_lost;
  int unsigned n_failed_zero;
  localparam logic [15:0] FailedJobZero = 16'h4300;
  int unsigned clean_runs;
  int unsigned clean_errors;
  int unsigned misses_listed;

  localparam int unsigned MaxMissesListed = 40;

  function automatic string site_name(int unsigned site);
    case (site)
      SitePc: return "PC";
      SiteStack: return "call stack";
      SiteWord: return "ROM word";
      SiteOvlPc: return "PC in overlay";
      SiteOvlWord: return "overlay word";
      SiteCam: return "CAM redirect";
      SiteCamMiss: return "CAM no hit";
      SiteSreg: return "signature reg";
      SiteLoop: return "loop counter";
      SiteReg: return "register";
      default: return "wait timer";
    endcase
  endfunction

  function automatic string kind_name(int unsigned kind);
    case (kind)
      KindRom: return "ROM";
      KindRandom: return "random";
      KindRomPatched: return "ROM+p";
      KindRandomPatched: return "rand+p";
      default: return "all";
    endcase
  endfunction

  function automatic string escape_name(int unsigned esc);
    case (esc)
      EscNoWord: return "stall or hang, no wrong word";
      EscEntry: return "entry of a block that passes";
      EscCall: return "CALL of another block";
      EscWaitEvent: return "WAITE of another block";
      EscRet: return "RET of another block";
      EscOtherEnd: return "other block end";
      EscHeader: return "header word";
      EscRedirectLost: return "redirect dropped, ROM block runs";
      default: return "body words only";
    endcase
  endfunction

  function automatic string class_label(err_class_e cls);
    case (cls)
      ErrSignature: return "SIGNATURE";
      ErrEnterExit: return "ENTER_EXIT";
      ErrBlockLen: return "BLOCK_LEN";
      ErrTimeout: return "TIMEOUT";
      ErrStack: return "STACK";
      ErrParity: return "PARITY";
      ErrIllegal: return "ILLEGAL";
      ErrWindow: return "WINDOW";
      ErrCapture: return "CAPTURE";
      ErrDfi: return "DFI";
      ErrRefresh: return "REFRESH";
      ErrAbort: return "ABORT";
      default: return "NONE";
    endcase
  endfunction

  function automatic int unsigned site_bits(int unsigned site);
    case (site)
      SitePc, SiteOvlPc: return PcW;
      SiteStack: return PcW;
      SiteWord, SiteOvlWord: return WordW;
      SiteCam, SiteCamMiss: return CamBits;
      SiteLoop: return NumLoops * LoopW;
      SiteReg: return NumRegs * 32;
      SiteTimer: return TimerW;
      default: return SigW;
    endcase
  endfunction

  // An escape is filed by the first header or block-end word on the wrong path
  function automatic int unsigned escape_class(fault_t fault, outcome_t out);
    insn_t insn;
    if (fault.site == SiteCam && fault.bit_index == CamBits - 1) return EscRedirectLost;
    if (out.truncated) return EscNoWord;
    if (!out.struct_found) return EscBody;
    insn = insn_t'(out.struct_word);
    case (word_kind(
        out.struct_word
    ))
      KindSigD: return EscEntry;
      KindBlkEnd: begin
        if (insn.opcode == OpCall) return EscCall;
        if (insn.opcode == OpWaitEvent) return EscWaitEvent;
        if (insn.opcode == OpRet) return EscRet;
        return EscOtherEnd;
      end
      default:  return EscHeader;
    endcase
  endfunction

  // Fallback and retry of a patched run
  task automatic check_retry(profile_t run_profile, fault_t fault, outcome_t out);
    string where;
    where = $sformatf(
        "injection %0d, %s job %0d, %s bit %0d at cycle %0d",
        injection_index,
        image_name,
        run_profile.job,
        site_name(
            fault.site
        ),
        fault.bit_index,
        fault.cycle
    );
    if (out.fallback) n_fallback++;
    else n_kept_patch++;
    if (is_cf_fault(out.detect_class) && out.ovl_before && !out.job_ended && !out.fallback) begin
      fail($sformatf(
           "%s: %s in patched code left redirects on", where, class_label(out.detect_class)));
    end
    if (out.fallback && !out.ovl_before) begin
      fail($sformatf("%s: redirects turned off without an overlay fetch", where));
    end
    if (!out.retry_done) begin
      fail($sformatf("%s: retried job did not finish: %s", where, out.retry_note));
      return;
    end
    if (out.fallback && out.retry_ovl)
      fail($sformatf("%s: overlay fetched after the fallback", where));
    // With no job code committed the ROM's recovery answers the command as
    // failed job 0 (reason 4), so firmware can issue it again. Any other
    // status of such a run means the command was lost.
    if (!out.job_recorded) begin
      n_unrecorded++;
      if (out.retry_status != gold_status) begin
        if (is_rom_image && (out.retry_status[15:0] == FailedJobZero)) begin
          n_failed_zero++;
        end else begin
          n_lost++;
          $display("%s", $sformatf(
                             {"[fault] note: %s: %s at cycle %0d before a job code was committed, ",
                              "command lost (status %08h, clean run %08h)"}, where, class_label(
                               out.detect_class), out.detect_cycle, out.retry_status, gold_status));
          if (is_rom_image) fail($sformatf("%s: the ROM left a taken command with no status", where));
        end
      end
      return;
    end
    // The wrong path can pass a checkpoint before the error and commit a
    // progress record of its own; the retry then runs what that record says
    if (is_rom_image && out.record_job != 8'(run_profile.job)) begin
      n_record_bad++;
      $display("%s", $sformatf(
                         {"[fault] note: %s: progress record of job %0d committed on the wrong ",
                          "path, retry ended with status %08h"}, where, out.record_job,
                           out.retry_status));
      return;
    end
    if (out.retry_status != gold_status) begin
      fail($sformatf(
           "%s: retried job ended with status %08h, clean run %08h",
           where,
           out.retry_status,
           gold_status
           ));
      return;
    end
    if (out.fallback) n_retry_rom++;
    else n_retry_patched++;
  endtask

  task automatic account(profile_t run_profile, fault_t fault, outcome_t out);
    int unsigned latency;
    int unsigned site;
    int unsigned kind;
    site = fault.site;
    kind = image_kind;
    n_injected[site][kind]++;
    if (out.held_at_injection) n_held[site][kind]++;
    if (out.detected) class_count[site][out.detect_class]++;
    if (out.detected && !out.recovered) begin
      fail($sformatf(
           "%s job %0d: no recovery vector after %s detected at cycle %0d",
           image_name,
           run_profile.job,
           class_label(
               out.detect_class
           ),
           out.detect_cycle
           ));
    end
    if (out.detected && out.recovered && patched_run) check_retry(run_profile, fault, out);
    if (site == SiteSreg) begin
      if (out.sreg_masked && !out.detected) n_sreg_masked++;
      else if (!out.sreg_expect && !out.detected) n_sreg_none++;
      else begin
        n_altered[site][kind]++;
        if (out.detected) begin
          n_detected[site][kind]++;
          latency = out.detect_cycle - fault.cycle;
          if (latency > worst_wall[site][kind]) worst_wall[site][kind] = latency;
          if (latency > worst_bound[site][kind]) worst_bound[site][kind] = latency;
        end else begin
          n_missed[site][kind]++;
          report_miss(run_profile, fault, out);
        end
      end
      return;
    end
    if (!out.diverged) begin
      if (out.detected) n_no_diverge_err[site][kind]++;
      return;
    end
    n_altered[site][kind]++;
    if (!out.detected) begin
      n_missed[site][kind]++;
      esc_missed[site][escape_class(fault, out)]++;
      report_miss(run_profile, fault, out);
      return;
    end
    latency = out.detect_cycle - out.diverge_cycle;
    if (latency > worst_wall[site][kind]) worst_wall[site][kind] = latency;
    if (latency > timeout_bound + 1) begin
      // A late detection counts against the rate like a miss
      n_late[site][kind]++;
      esc_late[site][escape_class(fault, out)]++;
      $display("%s", $sformatf(
                         {"[fault] late (injection %0d): %s job %0d, %s bit %0d at cycle %0d ",
                          "detected %0d cycles after divergence (%0d not waiting or stalled), ",
                          "bound %0d, %s"}, injection_index, image_name, run_profile.job,
                           site_name(site), fault.bit_index, fault.cycle, latency, out.counted,
                           timeout_bound, escape_name(escape_class(fault, out))));
    end else begin
      n_detected[site][kind]++;
      if (latency > worst_bound[site][kind]) worst_bound[site][kind] = latency;
    end
  endtask

  task automatic report_miss(profile_t run_profile, fault_t fault, outcome_t out);
    // Every miss of the target population is listed, the others up to a cap
    if (fault.site >= NumTargetSites) begin
      if (misses_listed >= MaxMissesListed) return;
      misses_listed++;
    end
    $display("%s", $sformatf(
                       {"[fault] undetected (injection %0d): %s job %0d, %s bit %0d at cycle %0d ",
                        "(golden pc %03h), diverged at %0d%s, %s at %03h"}, injection_index,
                         image_name, run_profile.job, site_name(fault.site), fault.bit_index,
                         fault.cycle, last_gold_pc(fault.cycle), out.diverge_cycle,
                         out.truncated ? " (path cut short)" : "", escape_name(
                         escape_class(fault, out)), out.struct_pc));
  endtask

  function automatic logic [PcW-1:0] last_gold_pc(int unsigned cycle);
    for (int unsigned k = 0; k < gold_words; k++) begin
      if (gold_cycle[k] >= cycle) return gold_pc[k];
    end
    return '0;
  endfunction

  // Injection cycles of a site: anywhere in the run, or where the site holds
  // a live value (stack entries, overlay fetches, fetches of a patched run
  // through the CAM, a running timer)
  function automatic bit pick_cycle(int unsigned site, output int unsigned cycle,
                                    output int unsigned select);
    int unsigned pick;
    select = 0;
    case (site)
      SiteStack: begin
        if (cycles_live.size() == 0) return 1'b0;
        cycle = cycles_live[draw(cycles_live.size())];
      end
      SiteOvlPc: begin
        if (cycles_ovl_pc.size() == 0) return 1'b0;
        cycle = cycles_ovl_pc[draw(cycles_ovl_pc.size())];
      end
      SiteOvlWord: begin
        if (cycles_ovl_word.size() == 0) return 1'b0;
        cycle = cycles_ovl_word[draw(cycles_ovl_word.size())];
      end
      SiteCam: begin
        if (cycles_cam.size() == 0) return 1'b0;
        pick   = draw(cycles_cam.size());
        cycle  = cycles_cam[pick];
        select = cycles_cam_cand[pick];
      end
      SiteCamMiss: begin
        if (cycles_miss.size() == 0) return 1'b0;
        pick   = draw(cycles_miss.size());
        cycle  = cycles_miss[pick];
        select = cycles_miss_cand[pick];
      end
      SiteTimer: begin
        if (cycles_timer.size() == 0) return 1'b0;
        cycle = cycles_timer[draw(cycles_timer.size())];
      end
      default: cycle = draw_between(1, gold_end - 1);
    endcase
    return 1'b1;
  endfunction

  task automatic campaign_image(profile_t run_profile, int unsigned per_site);
    bit       ok;
    fault_t   fault;
    outcome_t out;
    golden_run(run_profile, ok);
    clean_runs++;
    if (!ok) begin
      clean_errors++;
      return;
    end
    cycles_live.delete();
    for (int unsigned c = 1; c < gold_end; c++) begin
      if (gold_depth[c-1] != 0) cycles_live.push_back(c);
    end
    for (int unsigned site = 0; site < NumSites; site++) begin
      for (int unsigned n = 0; n < per_site; n++) begin
        fault.site = site;
        if (!pick_cycle(site, fault.cycle, fault.select)) break;
        if (fault.cycle >= gold_end) continue;
        if (site == SiteStack) begin
          fault.bit_index = draw(32'(gold_depth[fault.cycle-1])) * PcW + draw(PcW);
        end else if (site == SiteCamMiss) begin
          fault.bit_index = CamBits - 1;
        end else begin
          fault.bit_index = draw(site_bits(site));
        end
        // The signature stack and the loop flags carry assertions that tie
        // them to the upset register and would flag the upset itself, so
        // they are off for these runs.
        if (site == SiteSreg) $assertoff(0, u_cfc.u_sig);
        if (site == SiteLoop) $assertoff(0, u_seq.u_exec);
        injected_run(run_profile, fault, out);
        if (site == SiteSreg) $asserton(0, u_cfc.u_sig);
        if (site == SiteLoop) $asserton(0, u_seq.u_exec);
        account(run_profile, fault, out);
        injection_index++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------

  function automatic string percent(int unsigned part, int unsigned whole);
    if (whole == 0) return "n/a";
    return $sformatf("%0.1f%%", 100.0 * real'(part) / real'(whole));
  endfunction

  // Left-justified (negative width) or right-justified column
  function automatic string column(string text, int width);
    string padded;
    padded = text;
    while (padded.len() < (width < 0 ? -width : width)) begin
      padded = width < 0 ? {padded, " "} : {" ", padded};
    end
    return padded;
  endfunction

  function automatic string number(int unsigned value, int width);
    return column($sformatf("%0d", value), width);
  endfunction

  task automatic print_site(int unsigned site, output int unsigned altered_all,
                            output int unsigned detected_all);
    altered_all  = 0;
    detected_all = 0;
    for (int unsigned kind = 0; kind <= NumImageKinds; kind++) begin
      int unsigned inj, held, alt, det, late, missed, wall, bound;
      inj = 0;
      missed = 0;
      held = 0;
      alt = 0;
      det = 0;
      late = 0;
      wall = 0;
      bound = 0;
      for (int unsigned k = 0; k < NumImageKinds; k++) begin
        if (kind < NumImageKinds && k != kind) continue;
        inj += n_injected[site][k];
        held += n_held[site][k];
        alt += n_altered[site][k];
        det += n_detected[site][k];
        late += n_late[site][k];
        missed += n_missed[site][k];
        if (worst_wall[site][k] > wall) wall = worst_wall[site][k];
        if (worst_bound[site][k] > bound) bound = worst_bound[site][k];
      end
      if (inj == 0 && kind < NumImageKinds) continue;
      $display("[fault] %s%s%s%s%s%s%s%s%s%s%s", column(site_name(site), -15), column(
               kind_name(kind), -7), number(inj, 9), number(held, 9), number(alt, 9), number(det, 9
               ), number(late, 6), number(missed, 8), column(percent(det, alt), 8), number(
               bound, 10), number(wall, 11));
      if (kind == NumImageKinds) begin
        altered_all  = alt;
        detected_all = det;
      end
    end
  endtask

  task automatic print_table(output int unsigned altered_total, output int unsigned detected_total);
    int unsigned alt, det;
    string header;
    altered_total = 0;
    detected_total = 0;
    header = $sformatf(
        "%s%s%s%s%s%s%s%s%s%s%s",
        column(
            "site", -15
        ),
        column(
            "images", -7
        ),
        column(
            "injected", 9
        ),
        column(
            "held", 9
        ),
        column(
            "altered", 9
        ),
        column(
            "detected", 9
        ),
        column(
            "late", 6
        ),
        column(
            "missed", 8
        ),
        column(
            "rate", 8
        ),
        column(
            "worst in", 10
        ),
        column(
            "worst all", 11
        )
    );
    $display(
        "[fault] CFC_TIMEOUT: longest block + %0d (ROM %0d), WAIT_LIMIT %0d, latency in cycles from divergence",
        TimeoutMargin, LongestBlock + TimeoutMargin, wait_limit);
    $display("[fault] target population");
    $display("[fault] %s", header);
    for (int unsigned site = 0; site < NumTargetSites; site++) begin
      print_site(site, alt, det);
      altered_total += alt;
      detected_total += det;
    end
    $display("[fault] outside the target population");
    $display("[fault] %s", header);
    for (int unsigned site = NumTargetSites; site < NumSites; site++) print_site(site, alt, det);

    for (int unsigned site = 0; site < NumSites; site++) begin
      string line;
      line = "";
      for (int unsigned cls = 1; cls < NumErrClasses; cls++) begin
        if (class_count[site][cls] != 0) begin
          line = {
            line, $sformatf(" %s %0d", class_label(err_class_e'(cls)), class_count[site][cls])
          };
        end
      end
      $display("[fault] classes of %s:%s", site_name(site), line);
    end

    // Escapes by class, target population first
    for (int unsigned part = 0; part < 2; part++) begin
      $display("[fault] escapes %s (missed/late by site)",
               part == 0 ? "of the target population" : "outside the target population");
      for (int unsigned esc = 0; esc < NumEscapes; esc++) begin
        int unsigned missed, late;
        string line;
        missed = 0;
        late   = 0;
        line   = "";
        for (int unsigned site = 0; site < NumSites; site++) begin
          if ((site < NumTargetSites) != (part == 0)) continue;
          missed += esc_missed[site][esc];
          late += esc_late[site][esc];
          if (esc_missed[site][esc] + esc_late[site][esc] != 0) begin
            line = {
              line,
              $sformatf(", %s %0d/%0d", site_name(site), esc_missed[site][esc], esc_late[site][esc])
            };
          end
        end
        if (missed + late != 0) begin
          $display("[fault]   %s: missed %0d, late %0d%s", escape_name(esc), missed, late, line);
        end
      end
    end
    for (int unsigned site = 0; site < NumSites; site++) begin
      int unsigned quiet;
      quiet = 0;
      for (int unsigned k = 0; k < NumImageKinds; k++) quiet += n_no_diverge_err[site][k];
      if (quiet != 0)
        $display("[fault] %s: %0d errors without a divergent word", site_name(site), quiet);
    end
    $display(
        "[fault] signature register: %0d overwritten before use, %0d never checked before the end",
        n_sreg_masked, n_sreg_none);
    $display("%s",
             $sformatf(
                 {"[fault] patched runs with an error: %0d fell back (%0d retried jobs ",
                  "finished on the ROM), %0d kept the patch (%0d finished), %0d with no job code ",
                  "committed (%0d of them answered as failed job 0, %0d with the command lost), ",
                  "%0d with a record of the wrong path"}, n_fallback, n_retry_rom, n_kept_patch,
                   n_retry_patched, n_unrecorded, n_failed_zero, n_lost, n_record_bad));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  string       test_name;
  bit          verbose;
  string       ucode_dir;
  int unsigned seed;
  int unsigned program_count;

  localparam logic [3:0] RomJobs[7] = '{4'd1, 4'd2, 4'd3, 4'd4, 4'd5, 4'd7, 4'd6};
  localparam logic [3:0] RomPatchJobs[2] = '{4'd1, 4'd5};

  task automatic read_file(string name, output bit ok);
    string path;
    path = {ucode_dir, "/", name};
    ok   = 1'b1;
    case (name)
      "rom.hex": begin
        for (int a = 0; a < RomWords; a++) rom_file[a] = 'x;
        $readmemh(path, rom_file);
        ok = !$isunknown(rom_file[0]) && !$isunknown(rom_file[RomWords-1]);
      end
      "fault_wl_patch.phex": begin
        for (int a = 0; a < PhexWords; a++) rom_patch_file[a] = 'x;
        $readmemh(path, rom_patch_file);
        ok = !$isunknown(rom_patch_file[0]) && !$isunknown(rom_patch_file[PhexWords-1]);
      end
      "fault/programs_info.hex": begin
        program_info[0] = 'x;
        $readmemh(path, program_info);
        ok = !$isunknown(program_info[0]);
      end
      "fault/programs.hex": begin
        program_file[program_count*SlotWords-1] = 'x;
        $readmemh(path, program_file);
        ok = !$isunknown(program_file[program_count*SlotWords-1]);
      end
      "fault/patches_info.hex": begin
        patch_info[program_count] = 'x;
        $readmemh(path, patch_info);
        ok = !$isunknown(patch_info[program_count]);
      end
      default: begin
        patch_file[program_count*PhexWords-1] = 'x;
        $readmemh(path, patch_file);
        ok = !$isunknown(patch_file[program_count*PhexWords-1]);
      end
    endcase
    if (!ok) fail($sformatf("cannot read %s", path));
  endtask

  task automatic load_files();
    bit ok;
    read_file("rom.hex", ok);
    read_file("fault_wl_patch.phex", ok);
    read_file("fault/programs_info.hex", ok);
    if (!ok) begin
      program_count = 0;
      return;
    end
    program_count = program_info[0] > MaxPrograms ? MaxPrograms : program_info[0];
    if (program_count == 0) begin
      fail("no random programs");
      return;
    end
    read_file("fault/programs.hex", ok);
    read_file("fault/patches_info.hex", ok);
    read_file("fault/patches.hex", ok);
  endtask

  task automatic clean_one(int unsigned kind, int unsigned index, profile_t run_profile,
                           ref longint unsigned cycles);
    bit ok;
    load_image(kind, index);
    golden_run(run_profile, ok);
    if (verbose) begin
      $display("[fault] clean %s job %0d: %0d cycles, %0d words", image_name, run_profile.job,
               gold_end, gold_words);
    end
    clean_runs++;
    cycles += 64'(gold_end);
    if (!ok) clean_errors++;
  endtask

  // Rounds of every ROM job, the patched leveling jobs, and a quarter of the
  // random programs, each plain and patched
  task automatic test_clean(int unsigned runs);
    int unsigned run;
    int unsigned rom_runs;
    int unsigned patched_runs;
    longint unsigned cycles;
    run = 0;
    rom_runs = 0;
    patched_runs = 0;
    cycles = 0;
    while (run < runs) begin
      for (int unsigned j = 0; j < $size(RomJobs) && run < runs; j++) begin
        clean_one(KindRom, 0, make_profile(1'b1, RomJobs[j]), cycles);
        rom_runs++;
        run++;
      end
      for (int unsigned j = 0; j < $size(RomPatchJobs) && run < runs; j++) begin
        clean_one(KindRomPatched, 0, make_profile(1'b1, RomPatchJobs[j]), cycles);
        rom_runs++;
        patched_runs++;
        run++;
      end
      for (int unsigned p = 0; p < program_count && run < runs; p++) begin
        if (draw(4) == 0) begin
          clean_one(KindRandom, p, make_profile(1'b0, 4'd0), cycles);
          run++;
        end
        if (draw(4) == 0 && run < runs) begin
          clean_one(KindRandomPatched, p, make_profile(1'b0, 4'd0), cycles);
          patched_runs++;
          run++;
        end
      end
    end
    $display("%s", $sformatf(
                       {"[fault] clean runs: %0d (%0d ROM jobs, %0d random programs, %0d runs ",
                        "patched) in %0d cycles, with an error or no finish: %0d"}, clean_runs,
                         rom_runs, clean_runs - rom_runs, patched_runs, cycles, clean_errors));
  endtask

  // Images in rounds of six: two ROM jobs, two random programs, one patched
  // random program and one patched leveling job
  task automatic test_campaign(int unsigned images, int unsigned per_site);
    int unsigned altered_total, detected_total;
    for (int unsigned i = 0; i < images; i++) begin
      case (i % 6)
        0, 3: begin
          load_image(KindRom, 0);
          campaign_image(make_profile(1'b1, RomJobs[(i/3)%$size(RomJobs)]), per_site);
        end
        2: begin
          load_image(KindRandomPatched, draw(program_count));
          campaign_image(make_profile(1'b0, 4'd0), per_site);
        end
        5: begin
          load_image(KindRomPatched, 0);
          campaign_image(make_profile(1'b1, RomPatchJobs[(i/6)%$size(RomPatchJobs)]), per_site);
        end
        default: begin
          load_image(KindRandom, draw(program_count));
          campaign_image(make_profile(1'b0, 4'd0), per_site);
        end
      endcase
    end
    print_table(altered_total, detected_total);
    $display("[fault] clean golden runs: %0d, with an error or no finish: %0d", clean_runs,
             clean_errors);
    $display("[fault] target upsets that altered control flow: %0d, detected in bound: %0d (%s)",
             altered_total, detected_total, percent(detected_total, altered_total));
    if (altered_total == 0) fail("no upset altered control flow");
    else if (100 * detected_total < 95 * altered_total) fail("detection rate below 95%");
    if (n_fallback == 0) fail("no patched run fell back to the ROM");
  endtask

  initial begin
    int unsigned images;
    int unsigned per_site;
    int unsigned runs;
    // Released resets fall in the update region of time zero, so every flop sees the edge
    rst_n <= 1'b0;
    cam_rst_n <= 1'b0;
    cam_active = 1'b0;
    redirect_en = 1'b0;
    cam_wr_en = 1'b0;
    cam_wr_index = '0;
    cam_wr_high = 1'b0;
    cam_wr_data = '0;
    patched_run = 1'b0;
    check_failures = 0;
    misses_listed = 0;
    injection_index = 0;
    n_fallback = 0;
    n_kept_patch = 0;
    n_retry_rom = 0;
    n_retry_patched = 0;
    n_unrecorded = 0;
    n_record_bad = 0;
    n_lost = 0;
    n_failed_zero = 0;
    n_sreg_masked = 0;
    n_sreg_none = 0;
    trace_index = '1;
    void'($value$plusargs("TRACE=%d", trace_index));
    clean_runs = 0;
    clean_errors = 0;
    test_name = "campaign";
    ucode_dir = "../../ucode";
    seed = 1;
    runs = 1000;
    images = 60;
    per_site = 12;
    verbose = $test$plusargs("VERBOSE");
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("UCODE_DIR=%s", ucode_dir));
    void'($value$plusargs("FAULT_SEED=%d", seed));
    void'($value$plusargs("RUNS=%d", runs));
    void'($value$plusargs("IMAGES=%d", images));
    void'($value$plusargs("PER_SITE=%d", per_site));

    // The stubs end every event wait within a few hundred cycles, so the
    // bench programs WAIT_LIMIT far below its reset value
    wait_limit = DefaultWaitLimit;
    void'($value$plusargs("WAIT_LIMIT=%d", wait_limit));
    rng_state = seed == 0 ? 32'h1 : seed;
    prof = make_profile(1'b0, 4'd0);
    repeat (2) @(negedge clk);
    cam_rst_n = 1'b1;
    load_files();
    $display("[fault] test %s seed %0d, %0d random programs", test_name, seed, program_count);
    if (check_failures == 0) begin
      case (test_name)
        "clean": test_clean(runs);
        "campaign": test_campaign(images, per_site);
        default: fail($sformatf("unknown test %s", test_name));
      endcase
    end
    if (check_failures == 0 && clean_errors == 0) $display("TEST fault_%s PASSED", test_name);
    else $error("TEST fault_%s FAILED (%0d failed checks)", test_name, check_failures);
    $finish;
  end

endmodule
