// Fault-injection testbench of the sequencer and the control-flow checker

module tb_cpt_fault;
  import cpt_pkg::*;
  import cpt_ucode_pkg::*;

  localparam int unsigned SlotWords = 512;
  localparam int unsigned MaxPrograms = 64;
  localparam int unsigned MaxCycles = 1 << 16;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned TimeoutMargin = 32;
  localparam int unsigned RecoveryWindow = 12;
  localparam int unsigned LateWatch = 16384;

  // Fault sites
  localparam int unsigned SitePc = 0;
  localparam int unsigned SiteStack = 1;
  localparam int unsigned SiteWord = 2;
  localparam int unsigned SiteSreg = 3;
  localparam int unsigned NumSites = 4;
  localparam int unsigned NumImageKinds = 2;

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
  } fault_t;

  // Outcome of one injected run
  typedef struct {
    bit          diverged;
    bit          truncated;
    int unsigned diverge_cycle;
    bit          detected;
    int unsigned detect_cycle;
    err_class_e  detect_class;
    int unsigned counted;
    bit          recovered;
    bit          held_at_injection;
    bit          sreg_expect;
    bit          sreg_masked;
  } outcome_t;

  logic clk;
  logic rst_n = 1'b1;

  // ---------------------------------------------------------------------------
  // Sequencer and checker
  // ---------------------------------------------------------------------------

  logic                                 rom_en;
  logic        [  RomAw-1:0]            rom_addr;
  logic        [  WordW-1:0]            rom_q;
  wire         [  WordW-1:0]            rom_data = rom_q;
  logic                                 ovl_en;
  logic        [  OvlAw-1:0]            ovl_addr;
  logic        [  WordW-1:0]            ovl_data;
  logic        [NumCand-1:0][RomAw-1:0] cam_key;
  cam_result_t [NumCand-1:0]            cam_result;
  logic                                 seq_safe;
  cfc_word_t                            cfc_word;
  cfc_exec_t                            cfc_exec;
  err_t                                 err;
  logic                                 chkpt;
  ureg_req_t                            ureg_req;
  ureg_rsp_t                            ureg_rsp;
  ureg_rsp_t                            ureg_rsp_stub;
  ureg_rsp_t                            ureg_rsp_cfc;
  phy_wr_t                              phy_wr;
  logic                                 commit_arm;
  wb_wr_t                               wb_wr;
  wb_rd_t                               wb_rd;
  ureg_rsp_t                            wb_rd_rsp;
  dce_req_t                             dce_req;
  logic                                 dce_ready;
  win_req_t                             win_req;
  win_done_t                            win_done;
  logic                                 edge_start;
  sweep_mode_e                          edge_mode;
  logic                                 track_start;
  logic        [NumEvents-1:0]          events;
  grp_result_t                          grp_result;
  logic                                 halted;
  logic        [    PcW-1:0]            seq_pc;
  logic                                 in_patched;
  cfc_stat_t                            cfc_stat;
  cfc_cfg_t                             cfc_cfg;

  cpt_seq u_seq (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .rom_en_o       (rom_en),
    .rom_addr_o     (rom_addr),
    .rom_data_i     (rom_data),
    .ovl_en_o       (ovl_en),
    .ovl_addr_o     (ovl_addr),
    .ovl_data_i     (ovl_data),
    .cam_key_o      (cam_key),
    .cam_result_i   (cam_result),
    .swap_i         (1'b0),
    .safe_o         (seq_safe),
    .cfc_word_o     (cfc_word),
    .cfc_exec_o     (cfc_exec),
    .err_i          (err),
    .chkpt_i        (chkpt),
    .ureg_req_o     (ureg_req),
    .ureg_rsp_i     (ureg_rsp),
    .phy_wr_o       (phy_wr),
    .phy_wr_ready_i (1'b1),
    .commit_arm_o   (commit_arm),
    .wb_wr_o        (wb_wr),
    .wb_wr_ready_i  (1'b1),
    .wb_rd_o        (wb_rd),
    .wb_rd_rsp_i    (wb_rd_rsp),
    .dce_req_o      (dce_req),
    .dce_ready_i    (dce_ready),
    .win_req_o      (win_req),
    .win_done_i     (win_done),
    .edge_start_o   (edge_start),
    .edge_mode_o    (edge_mode),
    .track_start_o  (track_start),
    .events_i       (events),
    .grp_result_i   (grp_result),
    .halted_o       (halted),
    .pc_o           (seq_pc)
  );

  cpt_cfc #(
    .PatchEnable (1'b1)
  ) u_cfc (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (cfc_cfg),
    .word_i       (cfc_word),
    .exec_i       (cfc_exec),
    .cap_err_i    (1'b0),
    .dfi_err_i    (1'b0),
    .ref_err_i    (1'b0),
    .win_err_i    (1'b0),
    .abort_i      (1'b0),
    .err_o        (err),
    .chkpt_o      (chkpt),
    .in_patched_o (in_patched),
    .stat_o       (cfc_stat),
    .ureg_req_i   (ureg_req),
    .ureg_rsp_o   (ureg_rsp_cfc)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Program memory: ROM port and an empty overlay, data one cycle after en
  // ---------------------------------------------------------------------------

  logic [WordW-1:0] rom_image[RomWords];
  logic [WordW-1:0] rom_file[RomWords];
  logic [WordW-1:0] program_file[MaxPrograms * SlotWords];
  logic [WordW-1:0] program_info[MaxPrograms + 1];

  always_ff @(posedge clk) begin
    if (rom_en) rom_q <= rom_image[rom_addr];
    if (ovl_en) ovl_data <= '0;
  end

  assign cam_result = '0;

  // ---------------------------------------------------------------------------
  // Stubs of the other units, all counted from the end of reset
  // ---------------------------------------------------------------------------

  profile_t    prof;
  int unsigned cycle_count;
  int unsigned win_count;
  int unsigned win_timer;
  int unsigned sweep_timer;
  int unsigned group_timer;
  int unsigned rd_timer;
  logic [15:0] flag_lfsr;
  logic        ev_cmd;
  logic        ev_tick;
  logic        ev_refowed;
  logic        ev_sweep;
  logic        ev_group;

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
          12'd11, 12'd12, 12'd13, 12'd14, 12'd15:
          return prof.job == 4'd7 ? 32'h8015_0A0C : 32'h0;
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
      default: return 32'h0;
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      win_count <= 0;
      win_timer <= 0;
      sweep_timer <= 0;
      group_timer <= 0;
      rd_timer <= 0;
      flag_lfsr <= prof.flag_seed | 16'h1;
      ev_cmd <= 1'b0;
      ev_tick <= 1'b0;
      ev_refowed <= 1'b0;
      ev_sweep <= 1'b0;
      ev_group <= 1'b0;
      win_done <= '0;
      grp_result <= '0;
      wb_rd_rsp <= '0;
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

      ev_group <= group_timer == 1;
      grp_result <= '0;
      if (group_timer == 1) begin
        grp_result.valid <= 1'b1;
        grp_result.all_pass <= flag_lfsr[0];
        grp_result.any_pass <= flag_lfsr[0] | flag_lfsr[1];
        grp_result.bit_pass <= {MaxBits{flag_lfsr[1]}};
        grp_result.lane_pass <= {MaxLanes{flag_lfsr[0]}};
        flag_lfsr <= {flag_lfsr[14:0], flag_lfsr[15] ^ flag_lfsr[13] ^ flag_lfsr[12] ^ flag_lfsr[10]};
      end
      group_timer <= group_timer > 0 ? group_timer - 1 : 0;
      if (dce_req.valid && dce_ready &&
          dce_req.op inside {DceGrpRd, DceGrpWr, DceGrpMpr, DceGrpLvl}) begin
        group_timer <= prof.group_delay;
      end

      // Result reads: one in flight, answered after a fixed latency
      wb_rd_rsp <= '0;
      if (rd_timer > 0) begin
        rd_timer <= rd_timer - 1;
        if (rd_timer == 1) begin
          wb_rd_rsp <= '{valid: 1'b1, rdata: {16'hFA17, 8'h0, wb_rd.addr}};
        end
      end else if (wb_rd.valid && !wb_rd_rsp.valid) begin
        rd_timer <= prof.rd_latency;
      end

      // An error withdraws what the units had in flight
      if (err.valid) begin
        win_timer <= 0;
        sweep_timer <= 0;
        group_timer <= 0;
        rd_timer <= 0;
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

  logic [PcW-1:0]    gold_pc[MaxCycles];
  logic [WordW-1:0]  gold_word[MaxCycles];
  int unsigned       gold_cycle[MaxCycles];
  logic [DepthW-1:0] gold_depth[MaxCycles];
  int unsigned       gold_words;
  int unsigned       gold_end;
  int unsigned       timeout_bound;
  bit                is_rom_image;
  string             image_name;

  // Errors and failures found by the checks of the testbench
  int unsigned       check_failures;
  int unsigned       injection_index;
  int unsigned       trace_index;

  // Failures are printed as they come and raised once at the end, so that
  // every simulator prints the whole table first.
  task automatic fail(string text);
    check_failures++;
    $display("[fault] FAIL: %s", text);
  endtask

  function automatic bit idle_wait(logic [PcW-1:0] pc);
    return (pc >= RomIdle && pc < RomIdleCmd) || (pc >= RomIdleTrack && pc < RomIdleTrack + 12'd4);
  endfunction

  task automatic load_image(bit rom, int unsigned index);
    is_rom_image = rom;
    if (rom) begin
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
  endtask

  task automatic start_run(profile_t run_profile);
    rst_n = 1'b0;
    prof = run_profile;
    cfc_cfg = '{timeout: TimeoutW'(timeout_bound), retry_limit: 8'd3, err_limit: 8'd4};
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Clean run: records the trace and checks that the program finishes without error
  task automatic golden_run(profile_t run_profile, output bit ok);
    bit finished;
    bit started;
    start_run(run_profile);
    started = 1'b0;
    gold_words = 0;
    finished = 1'b0;
    ok = 1'b1;
    for (int unsigned c = 0; c < MaxCycles; c++) begin
      @(negedge clk);
      #2;
      gold_depth[c] = cfc_exec.depth;
      if (cfc_word.valid) begin
        gold_pc[gold_words] = cfc_word.pc;
        gold_word[gold_words] = cfc_word.word;
        gold_cycle[gold_words] = c;
        gold_words++;
      end
      if (err.valid) begin
        fail($sformatf("clean run of %s (job %0d) raised class %s at cycle %0d, pc %03h", image_name,
                       run_profile.job, class_label(err.cls), c, cfc_exec.pc));
        ok = 1'b0;
        gold_end = c;
        return;
      end
      if (cfc_word.valid && cfc_word.pc == (run_profile.track_enable ? RomJobTrack : RomDispatchJob)) begin
        started = 1'b1;
      end
      if (!finished && (is_rom_image ? (cfc_exec.wait_begin && idle_wait(cfc_exec.pc) && started) :
                        halted)) begin
        finished = 1'b1;
        gold_end = c + 8;
      end
      if (finished && c >= gold_end) return;
    end
    fail($sformatf("clean run of %s (job %0d) did not finish in %0d cycles", image_name, run_profile.job,
                   MaxCycles));
    ok = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Injection: force the flipped value, release it before the next clock edge
  // ---------------------------------------------------------------------------

  logic [PcW-1:0]              forced_pc;
  logic [CallDepth*PcW-1:0]    forced_stack;
  logic [SigW-1:0]             forced_sreg;
  logic [WordW-1:0]            forced_word;

  // Registers keep the forced value after the release until their next
  // update, so a force of 1 ns in the second half of a cycle is one upset.
  // The ROM data is a net and is held through the next rising edge instead.
  task automatic inject(fault_t fault);
    case (fault.site)
      SitePc: begin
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
    bit          sreg_decided;
    out = '{diverged: 1'b0, truncated: 1'b0, diverge_cycle: 0, detected: 1'b0, detect_cycle: 0,
            detect_class: ErrNone, counted: 0, recovered: 1'b0, held_at_injection: 1'b0,
            sreg_expect: 1'b0, sreg_masked: 1'b0};
    handed = 0;
    vector_seen = 1'b0;
    sreg_decided = 1'b0;
    vector_cycle = 0;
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
        $display("%s", $sformatf({"[trace] %0d: word %0d pc %03h %08h | gold pc %03h %08h | exec pc %03h ",
                                   "call %0d ret %0d vec %0d wait %0d stall %0d depth %0d | sreg %04h | ",
                                   "err %0d %s"},
                                  c, cfc_word.valid, cfc_word.pc, cfc_word.word, gold_pc[handed], gold_word[handed], cfc_exec.pc,
                 cfc_exec.call, cfc_exec.ret, cfc_exec.vector, cfc_exec.waiting, cfc_exec.stall, cfc_exec.depth,
                 u_cfc.u_sig.sreg_q, err.valid, class_label(err.cls)));
      end

      // The first word that differs from the golden sequence
      if (cfc_word.valid) begin
        if (!out.diverged && (handed >= gold_words || cfc_word.pc != gold_pc[handed] ||
                              cfc_word.word != gold_word[handed])) begin
          out.diverged = 1'b1;
          out.diverge_cycle = c;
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
        end else if (cfc_word.valid && word_kind(cfc_word.word) == KindSigS || cfc_exec.ret ||
                     cfc_exec.vector || halted) begin
          sreg_decided = 1'b1;
          out.sreg_masked = 1'b1;
        end
      end

      if (err.valid && !out.detected) begin
        out.detected = 1'b1;
        out.detect_cycle = c;
        out.detect_class = err.cls;
        // A hang that hands no wrong word departs where the golden run handed its next one
        if (!out.diverged && handed < gold_words && gold_cycle[handed] < c) begin
          out.diverged = 1'b1;
          out.truncated = 1'b1;
          out.diverge_cycle = gold_cycle[handed];
        end
      end

      // After an error the sequencer must enter the recovery vector
      if (out.detected) begin
        if (cfc_exec.vector && !vector_seen) begin
          vector_seen = 1'b1;
          vector_cycle = c;
        end
        if (vector_seen && cfc_word.valid) begin
          out.recovered = cfc_word.pc == RecoveryVector;
          return;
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
      p.tick_first = p.cmd_first + draw_between(200, 400);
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
  int unsigned n_unrecovered[NumSites][NumImageKinds];
  int unsigned n_no_diverge_err[NumSites][NumImageKinds];
  int unsigned n_sreg_masked[NumImageKinds];
  int unsigned n_sreg_none[NumImageKinds];
  int unsigned worst_wall[NumSites][NumImageKinds];
  int unsigned worst_bound[NumSites][NumImageKinds];
  int unsigned class_count[NumSites][NumErrClasses];
  int unsigned clean_runs;
  int unsigned clean_errors;
  int unsigned misses_listed;

  localparam int unsigned MaxMissesListed = 40;

  function automatic string site_name(int unsigned site);
    case (site)
      SitePc: return "PC";
      SiteStack: return "call stack";
      SiteWord: return "fetched word";
      default: return "signature reg";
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
      SitePc: return PcW;
      SiteStack: return PcW;
      SiteWord: return WordW;
      default: return SigW;
    endcase
  endfunction

  task automatic account(int unsigned kind, profile_t run_profile, fault_t fault, outcome_t out);
    int unsigned latency;
    int unsigned site;
    site = fault.site;
    n_injected[site][kind]++;
    if (out.held_at_injection) n_held[site][kind]++;
    if (out.detected) class_count[site][out.detect_class]++;
    if (out.detected && !out.recovered) begin
      n_unrecovered[site][kind]++;
      fail($sformatf("%s job %0d: no recovery vector after %s detected at cycle %0d", image_name,
                     run_profile.job, class_label(out.detect_class), out.detect_cycle));
    end
    if (site == SiteSreg) begin
      if (out.sreg_masked && !out.detected) n_sreg_masked[kind]++;
      else if (!out.sreg_expect && !out.detected) n_sreg_none[kind]++;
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
      report_miss(run_profile, fault, out);
      return;
    end
    latency = out.detect_cycle - out.diverge_cycle;
    if (latency > worst_wall[site][kind]) worst_wall[site][kind] = latency;
    if (latency > timeout_bound + 1) begin
      // A late detection counts against the rate like a miss
      n_late[site][kind]++;
      $display({"[fault] late: injection %0d, %s job %0d: %s bit %0d at cycle %0d detected %0d cycles after ",
                "divergence (%0d not waiting or stalled), bound %0d"}, injection_index, image_name, run_profile.job,
               site_name(site), fault.bit_index, fault.cycle, latency, out.counted, timeout_bound);
    end else begin
      n_detected[site][kind]++;
      if (latency > worst_bound[site][kind]) worst_bound[site][kind] = latency;
    end
  endtask

  task automatic report_miss(profile_t run_profile, fault_t fault, outcome_t out);
    if (misses_listed >= MaxMissesListed) return;
    misses_listed++;
    $display("%s", $sformatf({"[fault] undetected (injection %0d): %s job %0d, %s bit %0d at cycle %0d ",
                              "(golden pc %03h), diverged at %0d%s"}, injection_index, image_name,
                             run_profile.job, site_name(fault.site), fault.bit_index, fault.cycle,
                             last_gold_pc(fault.cycle), out.diverge_cycle,
                             out.truncated ? " (path cut short)" : ""));
  endtask

  function automatic logic [PcW-1:0] last_gold_pc(int unsigned cycle);
    for (int unsigned k = 0; k < gold_words; k++) begin
      if (gold_cycle[k] >= cycle) return gold_pc[k];
    end
    return '0;
  endfunction

  // Injection sites of one image: cycles anywhere in the run, stack bits only in live entries
  task automatic campaign_image(int unsigned kind, profile_t run_profile, int unsigned per_site);
    bit       ok;
    fault_t   fault;
    outcome_t out;
    int unsigned live[$];
    golden_run(run_profile, ok);
    clean_runs++;
    if (!ok) begin
      clean_errors++;
      return;
    end
    live.delete();
    for (int unsigned c = 1; c < gold_end; c++) begin
      if (gold_depth[c-1] != 0) live.push_back(c);
    end
    for (int unsigned site = 0; site < NumSites; site++) begin
      for (int unsigned n = 0; n < per_site; n++) begin
        fault.site = site;
        if (site == SiteStack) begin
          if (live.size() == 0) break;
          fault.cycle = live[draw(live.size())];
          fault.bit_index = draw(32'(gold_depth[fault.cycle-1])) * PcW + draw(PcW);
        end else begin
          fault.cycle = draw_between(1, gold_end - 1);
          fault.bit_index = draw(site_bits(site));
        end
        // The signature stack's own assertions compare it with the register
        // and would flag the upset itself, so they are off for these runs.
        if (site == SiteSreg) $assertoff(0, u_cfc.u_sig);
        injected_run(run_profile, fault, out);
        if (site == SiteSreg) $asserton(0, u_cfc.u_sig);
        account(kind, run_profile, fault, out);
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

  task automatic print_table(output int unsigned altered_total, output int unsigned detected_total);
    err_class_e cls_name;
    altered_total = 0;
    detected_total = 0;
    $display("[fault] CFC_TIMEOUT: LongestBlock + %0d (ROM %0d), latency in cycles from divergence", TimeoutMargin,
             LongestBlock + TimeoutMargin);
    $display("[fault] %s%s%s%s%s%s%s%s%s%s%s", column("site", -14), column("images", -7),
             column("injected", 9), column("held", 9), column("altered", 9), column("detected", 9),
             column("late", 6), column("missed", 8), column("rate", 8), column("worst in", 10),
             column("worst all", 11));
    for (int unsigned site = 0; site < NumSites; site++) begin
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
        $display("[fault] %s%s%s%s%s%s%s%s%s%s%s", column(site_name(site), -14),
                 column(kind == 0 ? "ROM" : kind == 1 ? "random" : "all", -7), number(inj, 9),
                 number(held, 9), number(alt, 9), number(det, 9), number(late, 6),
                 number(missed, 8), column(percent(det, alt), 8), number(bound, 10), number(wall, 11));
        if (kind == NumImageKinds && site != SiteSreg) begin
          altered_total += alt;
          detected_total += det;
        end
      end
    end
    for (int unsigned site = 0; site < NumSites; site++) begin
      string line;
      line = "";
      for (int unsigned cls = 1; cls < NumErrClasses; cls++) begin
        if (class_count[site][cls] != 0) begin
          cls_name = err_class_e'(cls);
          line = {line, $sformatf(" %s %0d", class_label(cls_name), class_count[site][cls])};
        end
      end
      $display("[fault] classes of %s:%s", site_name(site), line);
    end
    for (int unsigned site = 0; site < NumSites; site++) begin
      int unsigned quiet;
      quiet = n_no_diverge_err[site][0] + n_no_diverge_err[site][1];
      if (quiet != 0) $display("[fault] %s: %0d errors without a divergent word", site_name(site), quiet);
    end
    $display("[fault] signature register: %0d overwritten before use, %0d never checked before the end",
             n_sreg_masked[0] + n_sreg_masked[1], n_sreg_none[0] + n_sreg_none[1]);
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

  task automatic load_files();
    string path;
    for (int a = 0; a < RomWords; a++) rom_file[a] = 'x;
    path = {ucode_dir, "/rom.hex"};
    $readmemh(path, rom_file);
    if ($isunknown(rom_file[0]) || $isunknown(rom_file[RomWords-1])) begin
      fail($sformatf("cannot read %s", path));
    end
    program_info[0] = 'x;
    path = {ucode_dir, "/fault/programs_info.hex"};
    $readmemh(path, program_info);
    if ($isunknown(program_info[0])) begin
      fail($sformatf("cannot read %s", path));
      program_count = 0;
    end else begin
      program_count = program_info[0] > MaxPrograms ? MaxPrograms : program_info[0];
      path = {ucode_dir, "/fault/programs.hex"};
      program_file[program_count*SlotWords-1] = 'x;
      $readmemh(path, program_file);
      if ($isunknown(program_file[program_count*SlotWords-1])) fail($sformatf("cannot read %s", path));
    end
  endtask

  task automatic test_clean(int unsigned runs);
    bit ok;
    int unsigned run;
    int unsigned rom_runs;
    longint unsigned cycles;
    run = 0;
    rom_runs = 0;
    cycles = 0;
    while (run < runs) begin
      for (int unsigned j = 0; j < $size(RomJobs) && run < runs; j++) begin
        load_image(1'b1, 0);
        golden_run(make_profile(1'b1, RomJobs[j]), ok);
        if (verbose) begin
          $display("[fault] clean %s job %0d: %0d cycles, %0d words", image_name, RomJobs[j], gold_end,
                   gold_words);
        end
        clean_runs++;
        rom_runs++;
        cycles += 64'(gold_end);
        run++;
        if (!ok) clean_errors++;
      end
      for (int unsigned p = 0; p < program_count && run < runs; p++) begin
        if (draw(4) != 0) continue;
        load_image(1'b0, p);
        golden_run(make_profile(1'b0, 4'd0), ok);
        if (verbose) $display("[fault] clean %s: %0d cycles, %0d words", image_name, gold_end, gold_words);
        clean_runs++;
        cycles += 64'(gold_end);
        run++;
        if (!ok) clean_errors++;
      end
    end
    $display("%s", $sformatf({"[fault] clean runs: %0d (%0d ROM jobs, %0d random programs) in %0d cycles, ",
                              "with an error or no finish: %0d"}, clean_runs, rom_runs, clean_runs - rom_runs,
                             cycles, clean_errors));
  endtask

  task automatic test_campaign(int unsigned images, int unsigned per_site);
    int unsigned altered_total, detected_total;
    for (int unsigned i = 0; i < images; i++) begin
      if (i % 3 == 0) begin
        load_image(1'b1, 0);
        campaign_image(0, make_profile(1'b1, RomJobs[(i/3)%$size(RomJobs)]), per_site);
      end else begin
        load_image(1'b0, draw(program_count));
        campaign_image(1, make_profile(1'b0, 4'd0), per_site);
      end
    end
    print_table(altered_total, detected_total);
    $display("[fault] clean golden runs: %0d, with an error or no finish: %0d", clean_runs, clean_errors);
    $display("[fault] PC, stack and word upsets that altered control flow: %0d, detected in bound: %0d (%s)",
             altered_total, detected_total, percent(detected_total, altered_total));
    if (altered_total == 0) fail("no upset altered control flow");
    else if (100 * detected_total < 95 * altered_total) fail("detection rate below 95%");
  endtask

  initial begin
    int unsigned runs;
    int unsigned images;
    int unsigned per_site;
    // Released resets fall in the update region of time zero, so every flop sees the edge
    rst_n <= 1'b0;
    check_failures = 0;
    misses_listed = 0;
    injection_index = 0;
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
    rng_state = seed == 0 ? 32'h1 : seed;
    prof = make_profile(1'b0, 4'd0);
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
