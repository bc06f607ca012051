// Instruction-level reference model of the sequencer, the checker and the unit
// registers the microcode sees. It runs the ROM image and the active patch, takes
// window grants, events and sweep results from the testbench, and records the
// transactions the block must produce: mode-register writes, setting writes, result
// and status words, and checker errors.

package cpt_tlm_pkg;
  import cpt_pkg::*;

  typedef struct {
    int unsigned kind;
    int unsigned addr;
    logic [31:0] data;
  } tlm_write_t;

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

  class cpt_tlm;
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
    bit          grant_next = 1'b1;
    int unsigned body_count;
    int unsigned body_len;
    int unsigned header_step;
    bit          granted;
    bit          cap_all;
    bit          cap_any;
    logic [7:0]  events_pending;
    logic [7:0]  events_taken;
    bit          halted;
    bit          waiting;
    logic [7:0]  wait_mask;

    // Unit register views
    logic [31:0] params[16];
    logic [15:0] cmd;
    logic [31:0] retry_limit = 3;
    logic [31:0] err_limit = 4;
    logic [31:0] track_cfg = 0;
    logic [31:0] edge_cfg[16];
    logic [31:0] edge_lane[MaxLanes];
    logic [31:0] results[ResWords];
    bit          result_valid[ResWords];

    // Recorded transactions and checker errors
    tlm_write_t  log[$];
    int unsigned errors = 0;
    int unsigned steps = 0;
    int unsigned overlay_steps = 0;
    string       last_error = "";

    function new();
      foreach (rom[k]) rom[k] = '0;
      foreach (ovl[k]) ovl[k] = '0;
      foreach (cam[i]) cam[i] = '0;
      foreach (params[i]) params[i] = '0;
      foreach (edge_cfg[i]) edge_cfg[i] = '0;
      foreach (edge_lane[i]) edge_lane[i] = '0;
      foreach (results[i]) begin
        results[i] = '0;
        result_valid[i] = 1'b0;
      end
      reset();
    endfunction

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
      header_step = 0;
      flag_z = 1'b0;
      flag_n = 1'b0;
      granted = 1'b0;
      events_pending = '0;
      events_taken = '0;
      halted = 1'b0;
      waiting = 1'b0;
    endfunction

    function void record(int unsigned kind, int unsigned addr, logic [31:0] data);
      tlm_write_t entry;
      entry.kind = kind;
      entry.addr = addr;
      entry.data = data;
      log.push_back(entry);
    endfunction

    function void check_error(string msg);
      errors++;
      last_error = msg;
      record(TxError, pc, 0);
      halted = 1'b1;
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
      redirects = 1'b1;
    endfunction

    // Fetch with the redirect CAM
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
        overlay_steps++;
        return ovl[fetch_pc - OvlBase];
      end
      return rom[fetch_pc[10:0]];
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
          if (index < 16) return edge_cfg[index];
          if (index >= EdgeIdxLane0 && index < EdgeIdxLane0 + MaxLanes) return edge_lane[index-EdgeIdxLane0];
          return '0;
        end
        SpaceSeq: begin
          if (index == SeqIdxEvents) return 32'(events_taken);
          if (index >= SeqIdxLoop0 && index < SeqIdxLoop0 + NumLoops) return 32'(loops[index-SeqIdxLoop0]);
          if (index == SeqIdxDepth) return call_stack.size();
          return '0;
        end
        default: return '0;
      endcase
    endfunction

    function void ureg_write(logic [15:0] uaddr, logic [31:0] value);
      logic [3:0] space = uaddr[15:12];
      logic [11:0] index = uaddr[11:0];
      case (space)
        SpacePhy: record(TxSetting, index, value);
        SpaceEdge: if (index < 16) edge_cfg[index] = value;
        default: ;
      endcase
    endfunction

    function bit alu(logic [3:0] func, logic [31:0] a, logic [31:0] b, output logic [31:0] y);
      bit write = 1'b1;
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
        AluMin: y = (a < b) ? a : b;
        AluMax: y = (a > b) ? a : b;
        default: y = '0;
      endcase
      if (func != AluMov) begin
        flag_z = (y == 0);
        flag_n = (func == AluSub || func == AluCmp) ? (a < b) : y[31];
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

    // Enter block at target: the next word must be its SIGD
    function void jump(logic [11:0] target);
      pc = target;
      header_step = 0;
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

      if (halted) return 1'b0;
      if (waiting) begin
        if ((events_pending & wait_mask) == 0) return 1'b0;
        events_taken = events_pending & wait_mask;
        events_pending &= ~wait_mask;
        waiting = 1'b0;
        return 1'b1;
      end

      fetch_pc = pc;
      word = fetch(fetch_pc, redirected, offset, src_sig);
      // A mid-block redirect ends the source block early and enters an overlay block
      // through its own header words
      if (redirected && offset != 0) begin
        if (body_count != offset || sreg != src_sig) begin
          check_error($sformatf("mid-block redirect at 0x%03h: count %0d offset %0d", pc, body_count, offset));
          return 1'b0;
        end
        header_step = 0;
      end
      pc = fetch_pc;
      steps++;
      if (^word !== 1'b0) begin
        check_error($sformatf("parity at 0x%03h", pc));
        return 1'b0;
      end
      op = opcode_e'(word[30:26]);
      rs_value = regs[word[21:18]];
      rt_value = regs[word[17:14]];

      // Headers
      if (header_step < 3) begin
        logic [15:0] value = word[15:0];
        if (op != opcode_e'(OpSigD + header_step)) begin
          check_error($sformatf("header word expected at 0x%03h", pc));
          return 1'b0;
        end
        if (op == OpSigD) begin
          sig_d = value;
        end else if (op == OpSigS) begin
          if ((sreg ^ areg ^ sig_d) != value) begin
            check_error($sformatf("signature at 0x%03h: 0x%04h, expected 0x%04h", pc, sreg ^ areg ^ sig_d,
                                  value));
            return 1'b0;
          end
          sreg = value;
          body_len = word[25:16];
        end else begin
          areg = value;
          body_count = 0;
        end
        header_step++;
        pc = pc + 1;
        return 1'b1;
      end
      if (is_header(op)) begin
        check_error($sformatf("header word inside a body at 0x%03h", pc));
        return 1'b0;
      end
      if (!is_legal(op)) begin
        check_error($sformatf("illegal opcode at 0x%03h", pc));
        return 1'b0;
      end
      body_count++;
      if (is_block_end(op) && body_count != body_len) begin
        check_error($sformatf("block length at 0x%03h: %0d, expected %0d", pc, body_count, body_len));
        return 1'b0;
      end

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
          results[addr] = rt_value;
          result_valid[addr] = 1'b1;
          record(TxResult, addr, rt_value);
        end
        OpStat: begin
          logic [31:0] value = word[22] ? rs_value : 32'(word[15:0]);
          record((word[25:24] == StatIrq) ? TxIrq : TxStatus, word[23], value);
        end
        OpMrs: record(TxMrs, word[24:22], word[25] ? 32'(rs_value[13:0]) : 32'(word[13:0]));
        OpDcmd: record(TxDcmd, word[25:22], {word[21:18], 28'(rt_value)});
        OpGroup: record(TxGroup, word[25:24], word[23] ? rs_value : 32'(word[7:0]));
        OpLoop: loops[word[25:24]] = word[23] ? 16'(rs_value) : word[15:0];
        OpSetCommit: ;
        OpWinRel: begin
          record(TxRelease, 0, 0);
          granted = 1'b0;
        end
        OpSweep: begin
          record(TxSweep, word[25:22], 0);
          events_pending[EvSweep] = 1'b1;
        end
        OpTrack: events_pending[EvSweep] = 1'b1;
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
          loops[word[23:22]]--;
          if (loops[word[23:22]] != 0) jump(word[11:0]);
          else jump(pc + 1);
          return 1'b1;
        end
        OpCall: begin
          if (call_stack.size() >= CallDepth) begin
            check_error("call stack overflow");
            return 1'b0;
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
            check_error("call stack underflow");
            return 1'b0;
          end
          areg = sig_stack.pop_back();
          sreg = sig_stack.pop_back();
          jump(call_stack.pop_back());
          return 1'b1;
        end
        OpWaitTimer: begin
          jump(pc + 1);
          return 1'b1;
        end
        OpWaitEvent: begin
          wait_mask = word[7:0];
          waiting = 1'b1;
          jump(pc + 1);
          return 1'b1;
        end
        OpWinReq: begin
          record(TxWreq, word[25:24], word[15:0]);
          granted = grant_next;
          jump(pc + 1);
          return 1'b1;
        end
        default: ;
      endcase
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

  endclass

endpackage
