// Instruction-level reference model of the sequencer, the checker and the unit
// registers the microcode sees, with its testbench API in cpt_tb_tlm.svh. A test calls
// tlm_expect_job(cmd) right before it writes CMD (after PARAM and CTRL) and tlm_check()
// once the job has ended and STATUS.WIN_HELD is clear. tlm_expect_idle() opens a span of
// tracking ticks alone, and tlm_set_patch(image) names the patch that a swap made active.
// Control-flow errors (classes 1 to 8) are predicted and followed through the recovery
// routine. A wait expiry cannot be timed here, so a test that provokes one sets
// wait_expiries to the number of event waits that must run out.

package cpt_tlm_pkg;
  import cpt_pkg::*;
  import cpt_ucode_pkg::ProtLo;
  import cpt_ucode_pkg::ProtHi;

  typedef struct {
    int unsigned kind;
    int unsigned addr;
    logic [31:0] data;
  } tlm_write_t;

  // A detected error as the checker logs it
  typedef struct {
    int unsigned cls;
    logic [11:0] pc;
    string       msg;
  } tlm_error_t;

  // A window request as the handshake monitor saw it
  typedef struct {
    int unsigned kind;
    bit          granted;
    int unsigned length;
    bit          ended;
  } tlm_request_t;

  // Kinds of recorded transactions
  localparam int unsigned TxMrs = 0;
  localparam int unsigned TxResult = 1;
  localparam int unsigned TxStatus = 2;
  localparam int unsigned TxIrq = 3;
  localparam int unsigned TxSetting = 4;
  localparam int unsigned TxDcmd = 5;
  localparam int unsigned TxGroup = 6;
  localparam int unsigned TxSweep = 7;
  localparam int unsigned TxWreq = 8;
  localparam int unsigned TxRelease = 9;
  localparam int unsigned TxError = 10;
  localparam int unsigned TxTrack = 11;

  localparam int unsigned NumClasses = 5;

  // Errors the model follows through recovery in one span before it gives up
  localparam int unsigned MaxSpanErrors = 16;

  // Documented fields of the edge unit's words
  localparam logic [31:0] LaneFields = 32'h0000_02FF;
  localparam logic [31:0] VrefLaneFields = 32'h0001_7F3F;
  localparam logic [31:0] BitFields = 32'h0007_3F3F;

  // Result RAM map of the ROM jobs
  localparam int unsigned ResWlBase = 32'h00;
  localparam int unsigned ResRgBase = 32'h08;
  localparam int unsigned ResReLane = 32'h10;
  localparam int unsigned ResWeLane = 32'h18;
  localparam int unsigned ResReBit = 32'h20;
  localparam int unsigned ResWeBit = 32'h48;
  localparam int unsigned ResWeScan = 32'h70;
  localparam int unsigned VrefSteps = 16;

  // Edge unit control and status bits
  localparam logic [31:0] EdgePause = 32'h1;
  localparam logic [31:0] EdgeResume = 32'h2;
  localparam logic [31:0] EdgePaused = 32'h8;

  class cpt_tlm;
    // Build
    int unsigned num_lanes;
    int unsigned num_bits;
    bit          patch_enable;

    // Program
    logic [31:0] rom[RomWords];
    logic [31:0] ovl[OvlWords];
    cam_entry_t  cam[CamEntries];
    bit          redirects = 1'b0;

    // Architectural state
    logic [11:0] pc;
    logic [31:0] regs[NumRegs];
    bit          flag_z;
    bit          flag_n;
    logic [15:0] loops[NumLoops];
    logic [11:0] call_stack[$];
    logic [15:0] sig_stack[$];
    logic [15:0] sreg;
    logic [15:0] areg;
    logic [15:0] sig_d;
    int unsigned body_count;
    int unsigned body_len;
    int unsigned block_writes;
    int unsigned header_step;
    bit          granted;
    // Group results are not modeled and stay 0, so a branch on them is not predicted
    bit          cap_all;
    bit          cap_any;
    logic [7:0]  events_pending;
    logic [7:0]  events_taken;
    bit          halted;
    bit          waiting;
    logic [7:0]  wait_mask;
    bit          hold;
    int unsigned win_kind;
    bit          pausing;
    bit          paused;

    // Release and checkpoint state. release_kind is the window whose WREL has run and
    // whose end the model cannot see; after an error it is unknown whether the release
    // was taken or dropped, which release_unsure marks until the recovery asks.
    int unsigned release_kind;
    bit          release_unsure;
    bit          setc_armed;
    bit          job_overlay;
    int unsigned wait_expiries = 0;
    logic [11:0] wait_pc;
    bit          wait_idle;
    int unsigned checkpoint_at;
    int unsigned rollback_addr[$];
    logic [31:0] rollback_data[$];

    // Checker registers the recovery routine reads
    int unsigned consecutive = 0;
    int unsigned last_class = 0;
    int unsigned err_count[NumErrClasses];
    tlm_error_t  detected[$];
    bit          fell_back = 1'b0;

    // Unit register views
    logic [31:0] params[16];
    logic [15:0] cmd;
    logic [31:0] retry_limit = 3;
    logic [31:0] err_limit = 4;
    logic [31:0] track_cfg = 0;
    logic [31:0] edge_cfg[16];
    logic [31:0] edge_lane[MaxLanes];
    logic [31:0] edge_vref_lane[MaxLanes];
    logic [31:0] edge_vref_bit[MaxBits];
    logic [31:0] results[ResWords];
    bit          result_valid[ResWords];

    // Live and committed PHY codes, by class and bit or lane
    logic [5:0]  codes[NumClasses][MaxBits];
    logic [5:0]  committed[NumClasses][MaxBits];

    // Inputs from the monitors: result words after the span (sweep results), window
    // requests in order, and the mode-register writes seen on the command port
    logic [31:0]  seen[ResWords];
    tlm_request_t requests[$];
    int unsigned  mrs_seen[$];
    bit           refowed_possible;

    // Per span: sweeps by mode, classes a sweep or tracking pass may move, values each
    // code took from the microcode
    int unsigned sweeps[4];
    bit          swept[NumClasses];
    bit          tracked;
    int unsigned code_log[NumClasses][MaxBits][$];
    int unsigned mrs_count;
    int unsigned paybacks;
    // Write-eye sweeps of the running job; a retry starts its Vref steps again
    int unsigned weye_steps;

    // Recorded transactions, checker errors and disagreements with the observations
    tlm_write_t  log[$];
    int unsigned errors = 0;
    int unsigned steps = 0;
    int unsigned overlay_steps = 0;
    int unsigned span_steps = 0;
    int unsigned span_overlay_steps = 0;
    string       last_error = "";
    string       mismatches[$];

    function new(int unsigned lanes = MaxLanes, bit patches = 1'b1);
      num_lanes = lanes;
      num_bits = lanes * LaneBits;
      patch_enable = patches;
      foreach (rom[k]) rom[k] = '0;
      foreach (ovl[k]) ovl[k] = '0;
      foreach (cam[i]) cam[i] = '0;
      foreach (params[i]) params[i] = '0;
      foreach (edge_cfg[i]) edge_cfg[i] = '0;
      foreach (edge_lane[i]) edge_lane[i] = '0;
      foreach (edge_vref_lane[i]) edge_vref_lane[i] = '0;
      foreach (edge_vref_bit[i]) edge_vref_bit[i] = '0;
      foreach (codes[c, k]) begin
        codes[c][k] = '0;
        committed[c][k] = '0;
      end
      foreach (err_count[c]) err_count[c] = 0;
      foreach (results[i]) begin
        results[i] = '0;
        result_valid[i] = 1'b0;
        seen[i] = '0;
      end
      events_pending = '0;
      reset();
    endfunction

    // Block reset: the vector clears the stacks and the checker registers. Pending
    // events, the edge unit's settings and the PHY codes are kept.
    function void reset();
      pc = ResetVector;
      sig_d = '0;
      foreach (regs[i]) regs[i] = '0;
      foreach (loops[i]) loops[i] = '0;
      call_stack.delete();
      sig_stack.delete();
      sreg = '0;
      areg = '0;
      body_count = 0;
      body_len = 0;
      block_writes = 0;
      header_step = 0;
      flag_z = 1'b0;
      flag_n = 1'b0;
      granted = 1'b0;
      events_taken = '0;
      halted = 1'b0;
      waiting = 1'b0;
      hold = 1'b0;
      win_kind = WinNone;
      pausing = 1'b0;
      paused = 1'b0;
      release_kind = WinNone;
      release_unsure = 1'b0;
      setc_armed = 1'b0;
      job_overlay = 1'b0;
      checkpoint_at = 0;
      rollback_addr.delete();
      rollback_data.delete();
    endfunction

    function void record(int unsigned kind, int unsigned addr, logic [31:0] data);
      tlm_write_t entry;
      entry.kind = kind;
      entry.addr = addr;
      entry.data = data;
      log.push_back(entry);
    endfunction

    // Checkpoint: buffer entries written so far are kept, and the codes become the
    // recovery point if a SETC is armed
    function void checkpoint();
      checkpoint_at = log.size();
      rollback_addr.delete();
      rollback_data.delete();
      if (setc_armed) begin
        foreach (codes[c, k]) committed[c][k] = codes[c][k];
        setc_armed = 1'b0;
      end
    endfunction

    // A detected control-flow error and the hardware's response in the next cycle:
    // restore, drop of the uncommitted buffer entries, flush, fallback and the vector
    function void check_error(int unsigned cls, string msg, logic [11:0] at = pc);
      tlm_write_t kept[$];
      tlm_error_t entry;
      int unsigned issued;
      int unsigned mrs_kept = 0;
      errors++;
      last_error = msg;
      entry.cls = cls;
      entry.pc = at;
      entry.msg = msg;
      detected.push_back(entry);
      if (errors > MaxSpanErrors) begin
        halted = 1'b1;
        return;
      end
      err_count[cls]++;
      consecutive++;
      last_class = cls;

      // Settings back to the recovery point
      foreach (codes[c, k]) begin
        if (codes[c][k] != committed[c][k]) begin
          codes[c][k] = committed[c][k];
          code_log[c][k].push_back(committed[c][k]);
        end
      end

      // Uncommitted results, status and interrupt-cause words are dropped, and so are
      // queued mode-register writes not yet issued. The queue drains in order, so the
      // MRS writes the bus has not shown by then are a tail of the predicted ones.
      while (rollback_addr.size() != 0) begin
        results[rollback_addr.pop_back()] = rollback_data.pop_back();
      end
      issued = 0;
      foreach (log[i]) begin
        if (log[i].kind != TxMrs) continue;
        if (issued < mrs_seen.size() && mrs_seen[issued] == ((log[i].addr << 16) | int'(log[i].data[13:0])) &&
            issued == mrs_kept) begin
          mrs_kept++;
        end
        issued++;
      end
      issued = 0;
      foreach (log[i]) begin
        if (i >= checkpoint_at && (log[i].kind == TxResult || log[i].kind == TxStatus || log[i].kind == TxIrq)) continue;
        if (log[i].kind == TxMrs) begin
          issued++;
          if (issued > mrs_kept) continue;
        end
        kept.push_back(log[i]);
      end
      mrs_count = mrs_kept;
      log = kept;
      record(TxError, at, cls);
      checkpoint_at = log.size();

      // A release queued before the error may or may not have been taken
      if (release_kind != WinNone) release_unsure = 1'b1;
      if (job_overlay && redirects) begin
        redirects = 1'b0;
        fell_back = 1'b1;
      end
      events_pending[EvSweep] = 1'b0;
      weye_steps = 0;
      pausing = 1'b0;
      paused = 1'b0;
      setc_armed = 1'b0;
      waiting = 1'b0;
      call_stack.delete();
      sig_stack.delete();
      sreg = '0;
      areg = '0;
      jump(RecoveryVector);
    endfunction

    // An error of class 9 to 11 that a test provoked at an idle wait. Its recovery
    // is not run here, only counted, so that the next span's recovery decisions
    // start from the checker registers the hardware holds.
    function void count_error(int unsigned cls);
      err_count[cls]++;
      consecutive++;
      last_class = cls;
    endfunction

    // Window kind as the recovery routine reads it. After an error behind a WREL the
    // recovery writes MR1 back only if the window was still held, so the next mode-register
    // write on the bus tells which way it went. An update window looks the same either
    // way and is taken as held.
    function int unsigned read_win_kind();
      if (release_unsure) begin
        bit held = (release_kind == WinUpdate);
        if (!held && mrs_seen.size() > mrs_count) begin
          held = (mrs_seen[mrs_count] == ((1 << 16) | int'(params[1][13:0])));
        end
        release_unsure = 1'b0;
        if (held) begin
          for (int i = log.size() - 1; i >= 0; i--) begin
            if (log[i].kind == TxRelease) begin
              log[i].addr = WinNone;
              break;
            end
          end
          win_kind = release_kind;
          release_kind = WinNone;
        end
      end
      return win_kind;
    endfunction

    function void mismatch(string msg);
      mismatches.push_back(msg);
    endfunction

    // Start of a span: clear what the last comparison used
    function void begin_span();
      log.delete();
      mismatches.delete();
      requests.delete();
      mrs_seen.delete();
      refowed_possible = 1'b0;
      span_steps = steps;
      span_overlay_steps = overlay_steps;
      foreach (sweeps[m]) sweeps[m] = 0;
      foreach (swept[c]) swept[c] = 1'b0;
      foreach (code_log[c, k]) code_log[c][k].delete();
      foreach (codes[c, k]) committed[c][k] = codes[c][k];
      detected.delete();
      errors = 0;
      fell_back = 1'b0;
      checkpoint_at = 0;
      tracked = 1'b0;
      weye_steps = 0;
      mrs_count = 0;
      paybacks = 0;
    endfunction

    // Load a 548-word patch image as the active bank
    function void load_patch(logic [31:0] image[548]);
      for (int i = 0; i < CamEntries; i++) begin
        logic [31:0] lo = image[4+2*i];
        logic [31:0] hi = image[5+2*i];
        cam[i].valid = lo[0];
        cam[i].rom_addr = lo[11:1];
        cam[i].ovl_offset = lo[20:12];
        cam[i].blk_offset = hi[7:0];
        cam[i].src_sig = hi[23:8];
      end
      for (int k = 0; k < OvlWords; k++) ovl[k] = image[36+k];
    endfunction

    // Fetch with the redirect CAM. Outside the ROM and the active overlay, and in the
    // overlay of a build without patches, the word is illegal (opcode 0).
    function logic [31:0] fetch(ref logic [11:0] fetch_pc, output bit redirected,
                                output int unsigned offset, output logic [15:0] src_sig);
      redirected = 1'b0;
      offset = 0;
      src_sig = '0;
      if (fetch_pc < OvlBase && redirects) begin
        foreach (cam[i]) begin
          if (cam[i].valid && cam[i].rom_addr == fetch_pc[10:0]) begin
            redirected = 1'b1;
            offset = cam[i].blk_offset;
            src_sig = cam[i].src_sig;
            fetch_pc = OvlBase + cam[i].ovl_offset;
            break;
          end
        end
      end
      if (fetch_pc >= OvlBase) begin
        if (fetch_pc > OvlLimit || !patch_enable) return '0;
        overlay_steps++;
        job_overlay = 1'b1;
        return ovl[fetch_pc - OvlBase];
      end
      return rom[fetch_pc[10:0]];
    endfunction

    // PHY codes: lane classes have one code per lane
    function bit per_bit(int unsigned cls);
      return cls == PhyRdDq || cls == PhyWrDq;
    endfunction

    function int unsigned class_size(int unsigned cls);
      return per_bit(cls) ? num_bits : num_lanes;
    endfunction

    function logic [31:0] phy_read(logic [11:0] index);
      phy_index_t sel = phy_index_t'(index);
      if (sel.cls >= NumClasses || sel.index >= class_size(sel.cls)) return '0;
      return 32'(codes[sel.cls][sel.index]);
    endfunction

    function void phy_write(logic [11:0] index, logic [31:0] value);
      phy_index_t sel = phy_index_t'(index);
      int unsigned cls = sel.cls;
      record(TxSetting, index, value);
      if (release_kind != WinNone && win_kind == WinNone) begin
        check_error(ErrWindow, $sformatf("setting write 0x%03h after the window's WREL", index));
        return;
      end
      if (win_kind == WinNone) begin
        check_error(ErrWindow, $sformatf("setting write 0x%03h outside a window", index));
        return;
      end
      if (cls >= NumClasses) return;
      for (int unsigned k = 0; k < class_size(cls); k++) begin
        bit hit;
        case (sel.sel)
          SelAll: hit = 1'b1;
          SelLane: hit = per_bit(cls) ? (k / LaneBits == sel.index) : (k == sel.index);
          default: hit = (k == sel.index);
        endcase
        if (hit && codes[cls][k] != value[5:0]) begin
          codes[cls][k] = value[5:0];
          code_log[cls][k].push_back(value[5:0]);
        end
      end
    endfunction

    // Sweep results. The edge unit's words are not visible before the microcode uses
    // them, so each sweep takes them from the result words the job leaves in the RAM
    // (seen). A Vref step of the write eye is visible only as its scan word, which
    // holds the smallest window over the lanes, so every lane reads that window.
    function void load_sweep(int unsigned mode);
      int unsigned count = weye_steps;
      case (mode)
        SweepLevel: begin
          foreach (edge_lane[l]) edge_lane[l] = seen[ResWlBase+l] & LaneFields;
          swept[PhyWrDqs] = 1'b1;
        end
        SweepGate: begin
          foreach (edge_lane[l]) edge_lane[l] = seen[ResRgBase+l] & LaneFields;
          swept[PhyRdGate] = 1'b1;
        end
        SweepReadEye: begin
          foreach (edge_vref_lane[l]) edge_vref_lane[l] = seen[ResReLane+l] & VrefLaneFields;
          foreach (edge_vref_bit[b]) edge_vref_bit[b] = seen[ResReBit+b] & BitFields;
          swept[PhyRdDq] = 1'b1;
        end
        SweepWriteEye: begin
          if (count < VrefSteps) begin
            foreach (edge_vref_lane[l]) edge_vref_lane[l] = seen[ResWeScan+count] & 32'h0000_7F00;
          end else begin
            foreach (edge_vref_lane[l]) edge_vref_lane[l] = seen[ResWeLane+l] & VrefLaneFields;
            foreach (edge_vref_bit[b]) edge_vref_bit[b] = seen[ResWeBit+b] & BitFields;
          end
          swept[PhyWrDq] = 1'b1;
          weye_steps++;
        end
        default: ;
      endcase
      sweeps[mode & 3]++;
    endfunction

    function logic [31:0] ureg_read(logic [15:0] uaddr);
      logic [3:0] space = uaddr[15:12];
      logic [11:0] index = uaddr[11:0];
      case (space)
        SpaceRegs: begin
          if (index < 16) return params[index];
          if (index == RegsIdxCmd) return 32'(cmd);
          if (index == RegsIdxRetryLimit) return retry_limit;
          if (index == RegsIdxErrLimit) return err_limit;
          if (index == RegsIdxTrackCfg) return track_cfg;
          return '0;
        end
        SpaceEdge: begin
          if (index == EdgeIdxStatus) return paused ? EdgePaused : '0;
          if (index == EdgeIdxLaneMask) return edge_cfg[index] & ((32'd1 << num_lanes) - 1);
          if (index < 16) return edge_cfg[index];
          if (index >= EdgeIdxLane0 && index < EdgeIdxLane0 + MaxLanes) return edge_lane[index-EdgeIdxLane0];
          if (index >= EdgeIdxVrefLane0 && index < EdgeIdxVrefLane0 + MaxLanes) begin
            return edge_vref_lane[index-EdgeIdxVrefLane0];
          end
          if (index >= EdgeIdxVrefBit0 && index < EdgeIdxVrefBit0 + MaxBits) return edge_vref_bit[index-EdgeIdxVrefBit0];
          return '0;
        end
        SpaceSeq: begin
          if (index == SeqIdxEvents) return 32'(events_taken);
          if (index >= SeqIdxLoop0 && index < SeqIdxLoop0 + NumLoops) return 32'(loops[index-SeqIdxLoop0]);
          if (index == SeqIdxDepth) return call_stack.size();
          return '0;
        end
        SpacePhy: return phy_read(index);
        SpaceCfc: begin
          if (index == CfcIdxLastClass) return last_class;
          if (index == CfcIdxConsecutive) return consecutive;
          if (index == CfcIdxInPatched) return 32'(job_overlay);
          if (index >= CfcIdxCount0 && index < CfcIdxCount0 + NumErrClasses) return err_count[index-CfcIdxCount0];
          return '0;
        end
        // No refresh is ever owed on the modeled path (see step)
        SpaceDce: begin
          if (index == DceIdxWinKind) return read_win_kind();
          if (index == DceIdxHold) return 32'(hold);
          return '0;
        end
        default: return '0;
      endcase
    endfunction

    function void ureg_write(logic [15:0] uaddr, logic [31:0] value);
      logic [3:0] space = uaddr[15:12];
      logic [11:0] index = uaddr[11:0];
      case (space)
        SpacePhy: phy_write(index, value);
        SpaceEdge: begin
          if (index == EdgeIdxControl) edge_control(value);
          else if (index < 16) edge_cfg[index] = value;
        end
        default: ;
      endcase
    endfunction

    // A pause asked for after a refresh-owed event stops the sweep at its next point,
    // and the sweep event then reports the pause. A resume runs it on to its end.
    function void edge_control(logic [31:0] value);
      if (value & EdgePause) begin
        paused = pausing;
        pausing = 1'b0;
      end
      if ((value & EdgeResume) && paused) begin
        paused = 1'b0;
        events_pending[EvSweep] = 1'b1;
      end
    endfunction

    function bit alu(logic [3:0] func, logic [31:0] a, logic [31:0] b, output logic [31:0] y);
      bit write = 1'b1;
      bit less = $signed(a) < $signed(b);
      case (func)
        AluAdd: y = a + b;
        AluSub: y = a - b;
        AluAnd: y = a & b;
        AluOr: y = a | b;
        AluXor: y = a ^ b;
        AluShl: y = a << b[4:0];
        AluShr: y = a >> b[4:0];
        AluMov: y = a;
        AluCmp: begin
          y = a - b;
          write = 1'b0;
        end
        AluMin: y = less ? a : b;
        AluMax: y = less ? b : a;
        default: y = '0;
      endcase
      if (func != AluMov) begin
        flag_z = (y == 0);
        flag_n = (func == AluSub || func == AluCmp) ? less : y[31];
      end
      return write;
    endfunction

    function bit condition(logic [3:0] cond);
      case (cond)
        CondZero: return flag_z;
        CondNotZero: return !flag_z;
        CondLess: return flag_n;
        CondGeq: return !flag_n;
        CondCapAll: return cap_all;
        CondCapNotAll: return !cap_all;
        CondCapAny: return cap_any;
        CondCapNone: return !cap_any;
        CondGrant: return granted;
        CondNoGrant: return !granted;
        default: return 1'b0;
      endcase
    endfunction

    // Block-ending words that carry the tag of their block
    function bit has_tag(opcode_e op);
      return op inside {OpJmp, OpBr, OpBrLoop, OpCall, OpRet, OpHalt, OpWaitEvent};
    endfunction

    // Enter block at target: the next word must be its SIGD
    function void jump(logic [11:0] target);
      pc = target;
      header_step = 0;
    endfunction

    // DRAM commands need a training or tracking window. A command refused here is
    // never issued, so the caller records nothing after the error.
    function void need_bus(string what);
      if (win_kind != WinTraining && win_kind != WinTracking) begin
        check_error(ErrWindow, $sformatf("%s outside a training or tracking window", what));
      end
    endfunction

    // A refresh-owed event during a sweep comes from the refresh timing and cannot be
    // predicted here. When the span raised REF_OWED, we take that branch where the
    // command port shows a payback next: the training mode left and entered again
    // through the same mode register (MR1 bit 7, MR3 bit 2 or MR6 bit 7).
    function bit payback_seen();
      int unsigned first;
      int unsigned second;
      int unsigned mode_bit;
      if (!refowed_possible || mrs_seen.size() < mrs_count + 2) return 1'b0;
      first = mrs_seen[mrs_count];
      second = mrs_seen[mrs_count+1];
      case (first >> 16)
        1, 6: mode_bit = 32'h80;
        3: mode_bit = 32'h4;
        default: return 1'b0;
      endcase
      return (first & mode_bit) == 0 && second == (first | mode_bit);
    endfunction

    // Grant of a window request, from the handshake monitor
    function bit take_grant(int unsigned kind, int unsigned bound);
      tlm_request_t seen_request;
      if (bound == 0) return 1'b0;
      if (requests.size() == 0) begin
        mismatch($sformatf("window request kind %0d bound %0d predicted, none seen", kind, bound));
        return 1'b0;
      end
      seen_request = requests.pop_front();
      if (seen_request.kind != kind) begin
        mismatch($sformatf("window request kind %0d seen, kind %0d predicted", seen_request.kind, kind));
      end
      if (!seen_request.granted && seen_request.ended &&
          (seen_request.length > bound || seen_request.length + 4 < bound)) begin
        mismatch($sformatf("window request kind %0d withdrawn after %0d cycles, bound %0d", kind,
                           seen_request.length, bound));
      end
      if (seen_request.granted && seen_request.length > bound) begin
        mismatch($sformatf("window request kind %0d granted after %0d cycles, bound %0d", kind,
                           seen_request.length, bound));
      end
      return seen_request.granted;
    endfunction

    // Execute one word. Returns 0 when the model stops at a wait it cannot end.
    function bit step();
      logic [31:0] word;
      logic [11:0] fetch_pc;
      bit redirected;
      int unsigned offset;
      logic [15:0] src_sig;
      opcode_e op;
      logic [31:0] rs_value;
      logic [31:0] rt_value;
      logic [31:0] result;
      int unsigned errors_at;

      if (halted) return 1'b0;
      if (waiting) begin
        logic [7:0] ready = events_pending & wait_mask;
        // An event wait that the test made run out
        if (!wait_idle && wait_expiries != 0) begin
          wait_expiries--;
          check_error(ErrTimeout, $sformatf("event wait at 0x%03h ran out", wait_pc), wait_pc);
          return 1'b1;
        end
        // The sweep is still running after a refresh-owed event
        if (wait_mask[EvRefOwed] && ready[EvSweep] && payback_seen()) begin
          events_taken = 8'(1 << EvRefOwed);
          pausing = 1'b1;
          paybacks++;
          waiting = 1'b0;
          return 1'b1;
        end
        if (ready == 0) return 1'b0;
        // The wait takes the lowest-numbered ready event, the others stay pending
        events_taken = ready & (~ready + 8'd1);
        events_pending &= ~events_taken;
        waiting = 1'b0;
        if (wait_idle) job_overlay = 1'b0;
        return 1'b1;
      end

      fetch_pc = pc;
      word = fetch(fetch_pc, redirected, offset, src_sig);
      // A mid-block redirect ends the source block early and enters an overlay block
      // through its own header words
      if (redirected && offset != 0 && header_step >= 3) begin
        if (body_count != offset || sreg != src_sig) begin
          check_error(ErrBlockLen, $sformatf("mid-block redirect at 0x%03h: count %0d offset %0d", pc, body_count,
                                             offset));
          return 1'b1;
        end
        header_step = 0;
      end
      pc = fetch_pc;
      steps++;
      if (^word !== 1'b0) begin
        check_error(ErrParity, $sformatf("parity at 0x%03h", pc));
        return 1'b1;
      end
      op = opcode_e'(word[30:26]);
      rs_value = regs[word[21:18]];
      rt_value = regs[word[17:14]];

      // Headers
      if (header_step < 3) begin
        logic [15:0] value = word[15:0];
        if (op != opcode_e'(OpSigD + header_step)) begin
          check_error(ErrEnterExit, $sformatf("header word expected at 0x%03h", pc));
          return 1'b1;
        end
        if (op == OpSigD) begin
          sig_d = value;
        end else if (op == OpSigS) begin
          if ((sreg ^ areg ^ sig_d) != value) begin
            check_error(ErrSignature, $sformatf("signature at 0x%03h: 0x%04h, expected 0x%04h", pc,
                                                sreg ^ areg ^ sig_d, value));
            return 1'b1;
          end
          checkpoint();
          sreg = value;
          body_len = word[25:16];
          block_writes = 0;
        end else begin
          areg = value;
          body_count = 0;
        end
        header_step++;
        pc = pc + 1;
        return 1'b1;
      end
      if (!is_legal(op)) begin
        check_error(ErrIllegal, $sformatf("illegal opcode at 0x%03h", pc));
        return 1'b1;
      end
      if (op == OpWaitEvent && word[25] && (pc >= OvlBase || pc[10:0] < ProtLo || pc[10:0] > ProtHi)) begin
        check_error(ErrIllegal, $sformatf("idle wait at 0x%03h outside the protected range", pc));
        return 1'b1;
      end
      if (is_header(op)) begin
        check_error(ErrEnterExit, $sformatf("header word inside a body at 0x%03h", pc));
        return 1'b1;
      end
      body_count++;
      if (is_block_end(op) && body_count != body_len) begin
        check_error(ErrBlockLen, $sformatf("block length at 0x%03h: %0d, expected %0d", pc, body_count, body_len));
        return 1'b1;
      end
      if (has_tag(op) && word[19:12] != sreg[7:0]) begin
        check_error(ErrBlockLen, $sformatf("block-end tag at 0x%03h: 0x%02h, Sreg 0x%04h", pc, word[19:12], sreg));
        return 1'b1;
      end
      if (op == OpRamWr || op == OpStat) begin
        block_writes++;
        if (block_writes > BlockWriteLimit) begin
          check_error(ErrWindow, $sformatf("more than %0d buffer writes in the block at 0x%03h", BlockWriteLimit, pc));
          return 1'b1;
        end
      end

      errors_at = errors;
      case (op)
        OpAlu: if (alu(word[3:0], rs_value, rt_value, result)) regs[word[25:22]] = result;
        OpAluI: if (alu(word[17:14], rs_value, 32'(word[13:0]), result)) regs[word[25:22]] = result;
        OpLi: begin
          if (word[21]) regs[word[25:22]][31:16] = word[15:0];
          else regs[word[25:22]] = 32'(word[15:0]);
        end
        OpMovR: regs[word[25:22]] = ureg_read(word[15:0]);
        OpMovW: ureg_write(word[15:0], regs[word[25:22]]);
        OpRamRd: regs[word[25:22]] = results[8'(rs_value + 32'(word[7:0]))];
        OpRamWr: begin
          logic [7:0] addr = 8'(rs_value + 32'(word[7:0]));
          rollback_addr.push_back(addr);
          rollback_data.push_back(results[addr]);
          results[addr] = rt_value;
          result_valid[addr] = 1'b1;
          record(TxResult, addr, rt_value);
        end
        OpStat: begin
          logic [31:0] value = word[22] ? rs_value : 32'(word[15:0]);
          record((word[25:24] == StatIrq) ? TxIrq : TxStatus, word[23], value);
          if (word[23]) consecutive = 0;
        end
        OpMrs: begin
          need_bus("MRS");
          if (errors != errors_at) return 1'b1;
          record(TxMrs, word[24:22], word[25] ? 32'(rs_value[13:0]) : 32'(word[13:0]));
          mrs_count++;
        end
        OpDcmd: begin
          case (word[25:22])
            DcmdHoldSet: hold = 1'b1;
            DcmdHoldClr: hold = 1'b0;
            default: begin
              need_bus("DRAM command");
              if (errors != errors_at) return 1'b1;
              record(TxDcmd, word[25:22], {word[21:18], 28'(rt_value)});
            end
          endcase
        end
        OpGroup: begin
          need_bus("group");
          if (errors != errors_at) return 1'b1;
          record(TxGroup, {word[17:14], word[25:24]}, word[23] ? rs_value : 32'(word[7:0]));
        end
        OpLoop: loops[word[25:24]] = word[23] ? 16'(rs_value) : word[15:0];
        OpSetCommit: setc_armed = 1'b1;
        OpWinRel: begin
          record(TxRelease, win_kind, 0);
          if (win_kind != WinNone) release_kind = win_kind;
          granted = 1'b0;
          win_kind = WinNone;
        end
        OpSweep: begin
          need_bus("sweep");
          if (errors != errors_at) return 1'b1;
          record(TxSweep, word[25:22], 0);
          load_sweep(word[25:22]);
          events_pending[EvSweep] = 1'b1;
        end
        OpTrack: begin
          need_bus("tracking pass");
          if (errors != errors_at) return 1'b1;
          record(TxTrack, 0, 0);
          // The edge unit writes MR3 around its probes when the entry word has bit 15
          if (edge_cfg[EdgeIdxMprEntry][15]) begin
            record(TxMrs, 3, 32'(edge_cfg[EdgeIdxMprEntry][13:0]));
            record(TxMrs, 3, 32'(edge_cfg[EdgeIdxMprExit][13:0]));
            mrs_count += 2;
          end
          tracked = 1'b1;
          swept[PhyRdDq] = 1'b1;
          swept[PhyRdGate] = 1'b1;
          events_pending[EvSweep] = 1'b1;
        end
        OpHalt: begin
          halted = 1'b1;
          return 1'b0;
        end
        OpJmp: begin
          jump(word[11:0]);
          return 1'b1;
        end
        OpBr: begin
          if (condition(word[25:22])) jump(word[11:0]);
          else jump(pc + 1);
          return 1'b1;
        end
        OpBrLoop: begin
          loops[word[21:20]]--;
          if (loops[word[21:20]] != 0) jump(word[11:0]);
          else jump(pc + 1);
          return 1'b1;
        end
        OpCall: begin
          if (call_stack.size() >= CallDepth) begin
            check_error(ErrStack, "call stack overflow");
            return 1'b1;
          end
          call_stack.push_back(pc + 1);
          sig_stack.push_back(sreg);
          sig_stack.push_back(areg);
          sreg = '0;
          areg = '0;
          jump(word[11:0]);
          return 1'b1;
        end
        OpRet: begin
          if (call_stack.size() == 0) begin
            check_error(ErrStack, "call stack underflow");
            return 1'b1;
          end
          areg = sig_stack.pop_back();
          sreg = sig_stack.pop_back();
          jump(call_stack.pop_back());
          return 1'b1;
        end
        OpWaitTimer: begin
          checkpoint();
          jump(pc + 1);
          return 1'b1;
        end
        OpWaitEvent: begin
          checkpoint();
          wait_mask = word[7:0];
          wait_pc = pc;
          wait_idle = word[25];
          waiting = 1'b1;
          jump(pc + 1);
          return 1'b1;
        end
        OpWinReq: begin
          int unsigned kind = word[25:24];
          int unsigned bound = word[23] ? int'(rs_value[15:0]) : int'(word[15:0]);
          if (win_kind != WinNone) begin
            check_error(ErrWindow, $sformatf("window request at 0x%03h while a window is held", pc));
            return 1'b1;
          end
          checkpoint();
          record(TxWreq, kind, bound);
          granted = take_grant(kind, bound);
          if (granted) begin
            win_kind = kind;
            release_kind = WinNone;
            release_unsure = 1'b0;
          end
          jump(pc + 1);
          return 1'b1;
        end
        default: ;
      endcase
      // An error at execute has already sent the model to the recovery vector
      if (errors != errors_at) return 1'b1;
      pc = pc + 1;
      return 1'b1;
    endfunction

    // Run until the model stops at a wait it cannot end, or a bound
    function int unsigned run(int unsigned bound = 200000);
      int unsigned count = 0;
      while (count < bound && step()) count++;
      return count;
    endfunction

    function void post_event(int unsigned ev);
      events_pending[ev] = 1'b1;
    endfunction

    // Run a span from the idle wait: the command (if any) and one tracking tick per
    // tracking request seen, in the order the requests were seen. A command that makes
    // no request runs at the first idle wait that no tracking request claims.
    function void run_span(bit have_cmd, logic [15:0] code);
      int unsigned guard = 0;
      while (!halted && guard < 64) begin
        void'(run());
        guard++;
        if (halted || !waiting) break;
        if (wait_mask[EvTick] && requests.size() != 0 && requests[0].kind == WinTracking &&
            track_cfg[31:16] != 0) begin
          post_event(EvTick);
        end else if (wait_mask[EvCmd] && have_cmd) begin
          cmd = code;
          post_event(EvCmd);
          have_cmd = 1'b0;
        end else begin
          break;
        end
      end
      if (have_cmd) mismatch($sformatf("command %0d was never taken", code));
      foreach (requests[i]) begin
        mismatch($sformatf("window request kind %0d seen, none predicted", requests[i].kind));
      end
      requests.delete();
    endfunction

  endclass

endpackage
