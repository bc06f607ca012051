// Catalpa-PTS shared types, ISA encoding and unit interfaces

package cpt_pkg;

  // Channel geometry
  localparam int unsigned MaxLanes = 5;
  localparam int unsigned LaneBits = 8;
  localparam int unsigned MaxBits = MaxLanes * LaneBits;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned NumPhases = 4;
  localparam int unsigned DelayW = 6;
  localparam int unsigned NumTaps = 1 << DelayW;
  localparam int unsigned NumBanks = 16;

  typedef logic [DelayW-1:0] code_t;

  // Microcode geometry
  localparam int unsigned WordW = 32;
  localparam int unsigned PcW = 12;
  localparam int unsigned RomAw = 11;
  localparam int unsigned RomWords = 1 << RomAw;
  localparam int unsigned OvlAw = 9;
  localparam int unsigned OvlWords = 1 << OvlAw;
  localparam logic [PcW-1:0] OvlBase = 12'h800;
  localparam logic [PcW-1:0] OvlLimit = 12'h9FF;
  localparam int unsigned NumRegs = 16;
  localparam int unsigned RegAw = 4;
  localparam int unsigned CallDepth = 4;
  localparam int unsigned DepthW = 3;
  localparam int unsigned NumLoops = 4;
  localparam int unsigned LoopW = 16;
  localparam int unsigned TimerW = 24;
  localparam int unsigned SigW = 16;
  localparam int unsigned BodyLenW = 10;
  localparam int unsigned BlkOffW = 8;
  localparam int unsigned NumEvents = 8;
  localparam int unsigned TagW = 8;

  // Fixed ROM addresses
  localparam logic [PcW-1:0] ResetVector = 12'h000;
  localparam logic [PcW-1:0] RecoveryVector = 12'h004;

  // Patch overlay
  localparam int unsigned CamEntries = 16;
  localparam int unsigned CamIdxW = 4;
  localparam int unsigned NumCand = 4;

  // Result RAM and write buffer
  localparam int unsigned ResAw = 8;
  localparam int unsigned ResWords = 1 << ResAw;
  localparam int unsigned WbDepth = 16;
  localparam int unsigned WbPtrW = 5;
  localparam int unsigned BlockWriteLimit = 16;

  // APB
  localparam int unsigned ApbAw = 16;
  localparam int unsigned ApbDw = 32;
  localparam int unsigned SubAw = 12;

  // Control-flow checker
  localparam int unsigned ErrCntW = 16;
  localparam int unsigned TimeoutW = 16;
  localparam int unsigned WaitW = 24;

  // ---------------------------------------------------------------------------
  // Instruction set
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    OpIllegal0  = 5'h00,
    OpSigD      = 5'h01,
    OpSigS      = 5'h02,
    OpSigA      = 5'h03,
    OpAlu       = 5'h04,
    OpAluI      = 5'h05,
    OpLi        = 5'h06,
    OpMovR      = 5'h07,
    OpMovW      = 5'h08,
    OpRamRd     = 5'h09,
    OpRamWr     = 5'h0A,
    OpStat      = 5'h0B,
    OpMrs       = 5'h0C,
    OpDcmd      = 5'h0D,
    OpGroup     = 5'h0E,
    OpLoop      = 5'h0F,
    OpSetCommit = 5'h10,
    OpWinRel    = 5'h11,
    OpSweep     = 5'h12,
    OpTrack     = 5'h13,
    OpIllegal14 = 5'h14,
    OpIllegal15 = 5'h15,
    OpIllegal16 = 5'h16,
    OpHalt      = 5'h17,
    OpJmp       = 5'h18,
    OpBr        = 5'h19,
    OpBrLoop    = 5'h1A,
    OpCall      = 5'h1B,
    OpRet       = 5'h1C,
    OpWaitTimer = 5'h1D,
    OpWaitEvent = 5'h1E,
    OpWinReq    = 5'h1F
  } opcode_e;

  // Generic view: parity, opcode, 26 operand bits
  typedef struct packed {
    logic        parity;
    opcode_e     opcode;
    logic [25:0] operand;
  } insn_t;

  // SIGD, SIGS, SIGA
  typedef struct packed {
    logic                parity;
    opcode_e             opcode;
    logic [BodyLenW-1:0] body_len;
    logic [SigW-1:0]     value;
  } insn_hdr_t;

  // ALU, register form
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    logic [RegAw-1:0] rd;
    logic [RegAw-1:0] rs;
    logic [RegAw-1:0] rt;
    logic [9:0]       unused;
    logic [3:0]       func;
  } insn_alu_t;

  // ALU, immediate form
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    logic [RegAw-1:0] rd;
    logic [RegAw-1:0] rs;
    logic [3:0]       func;
    logic [13:0]      imm;
  } insn_alui_t;

  // Load immediate: high=0 zero-extends into rd, high=1 replaces rd[31:16]
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    logic [RegAw-1:0] rd;
    logic             high;
    logic [4:0]       unused;
    logic [15:0]      imm;
  } insn_li_t;

  // MOVR (r is the destination) and MOVW (r is the source)
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    logic [RegAw-1:0] r;
    logic [5:0]       unused;
    logic [15:0]      uaddr;
  } insn_mov_t;

  // RRD: rd <= ram[rs + offset]; RWR: ram[rs + offset] <= rt
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    logic [RegAw-1:0] rd;
    logic [RegAw-1:0] rs;
    logic [RegAw-1:0] rt;
    logic [5:0]       unused;
    logic [ResAw-1:0] offset;
  } insn_ram_t;

  typedef enum logic [1:0] {
    StatStatus = 2'd0,
    StatIrq    = 2'd1,
    StatRsvd2  = 2'd2,
    StatRsvd3  = 2'd3
  } stat_kind_e;

  // STAT: status or interrupt-cause write through the write buffer
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    stat_kind_e       kind;
    logic             job_end;
    logic             use_reg;
    logic [RegAw-1:0] rs;
    logic [1:0]       unused;
    logic [15:0]      imm;
  } insn_stat_t;

  // MRS: mode register write, value from immediate or register
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    logic             use_reg;
    logic [2:0]       mr;
    logic [RegAw-1:0] rs;
    logic [3:0]       unused;
    logic [13:0]      value;
  } insn_mrs_t;

  typedef enum logic [3:0] {
    DcmdAct     = 4'd0,
    DcmdPre     = 4'd1,
    DcmdPreAll  = 4'd2,
    DcmdRef     = 4'd3,
    DcmdHoldSet = 4'd4,
    DcmdHoldClr = 4'd5
  } dcmd_kind_e;

  // DCMD: single DRAM command or refresh hold control
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    dcmd_kind_e       kind;
    logic [3:0]       bank;
    logic [RegAw-1:0] rs;
    logic [13:0]      unused;
  } insn_dcmd_t;

  typedef enum logic [1:0] {
    GrpRead  = 2'd0,
    GrpWrite = 2'd1,
    GrpMpr   = 2'd2,
    GrpLevel = 2'd3
  } grp_kind_e;

  // GRP: n training reads, writes, MPR reads or leveling pulses
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    grp_kind_e        kind;
    logic             use_reg;
    logic             unused_a;
    logic [RegAw-1:0] rs;
    logic [3:0]       bank;
    logic [5:0]       unused_b;
    logic [7:0]       count;
  } insn_grp_t;

  // LOOP: load a loop counter
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    logic [1:0]       lc;
    logic             use_reg;
    logic             unused_a;
    logic [RegAw-1:0] rs;
    logic [1:0]       unused_b;
    logic [15:0]      imm;
  } insn_loop_t;

  typedef enum logic [3:0] {
    SweepLevel   = 4'd0,
    SweepGate    = 4'd1,
    SweepReadEye = 4'd2,
    SweepWriteEye = 4'd3
  } sweep_mode_e;

  // SWEEP: start the sweep engine; parameters come from edge unit registers
  typedef struct packed {
    logic        parity;
    opcode_e     opcode;
    sweep_mode_e mode;
    logic [21:0] unused;
  } insn_sweep_t;

  typedef enum logic [3:0] {
    CondZero      = 4'd0,
    CondNotZero   = 4'd1,
    CondLess      = 4'd2,
    CondGeq       = 4'd3,
    CondCapAll    = 4'd4,
    CondCapNotAll = 4'd5,
    CondCapAny    = 4'd6,
    CondCapNone   = 4'd7,
    CondGrant     = 4'd8,
    CondNoGrant   = 4'd9
  } cond_e;

  // JMP, BR, BLC and CALL
  typedef struct packed {
    logic            parity;
    opcode_e         opcode;
    logic [3:0]      cond;
    logic [1:0]      lc;
    logic [TagW-1:0] tag;
    logic [PcW-1:0]  target;
  } insn_br_t;

  // WAITT: wait a number of cycles
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    logic             use_reg;
    logic [RegAw-1:0] rs;
    logic [20:0]      imm;
  } insn_waitt_t;

  // WAITE: wait for any event in the mask; an idle wait has no bound
  typedef struct packed {
    logic                 parity;
    opcode_e              opcode;
    logic                 idle;
    logic [4:0]           unused_a;
    logic [TagW-1:0]      tag;
    logic [3:0]           unused_b;
    logic [NumEvents-1:0] mask;
  } insn_waite_t;

  // Tag view of every tagged block end; HALT and RET have no other field
  typedef struct packed {
    logic            parity;
    opcode_e         opcode;
    logic [5:0]      unused_a;
    logic [TagW-1:0] tag;
    logic [11:0]     unused_b;
  } insn_end_t;

  typedef enum logic [1:0] {
    WinTraining = 2'd0,
    WinTracking = 2'd1,
    WinUpdate   = 2'd2,
    WinNone     = 2'd3
  } win_kind_e;

  // WREQ: request a window, give up after the grant bound
  typedef struct packed {
    logic             parity;
    opcode_e          opcode;
    win_kind_e        kind;
    logic             use_reg;
    logic             unused_a;
    logic [RegAw-1:0] rs;
    logic [1:0]       unused_b;
    logic [15:0]      bound;
  } insn_wreq_t;

  typedef enum logic [3:0] {
    AluAdd = 4'd0,
    AluSub = 4'd1,
    AluAnd = 4'd2,
    AluOr  = 4'd3,
    AluXor = 4'd4,
    AluShl = 4'd5,
    AluShr = 4'd6,
    AluMov = 4'd7,
    AluCmp = 4'd8,
    AluMin = 4'd9,
    AluMax = 4'd10
  } alu_func_e;

  // Events seen by WAITE
  typedef enum logic [2:0] {
    EvCmd     = 3'd0,
    EvTick    = 3'd1,
    EvSweep   = 3'd2,
    EvGroup   = 3'd3,
    EvRefOwed = 3'd4,
    EvSwap    = 3'd5,
    EvRsvd6   = 3'd6,
    EvRsvd7   = 3'd7
  } event_e;

  // Instruction kind as the checker sees it
  typedef enum logic [2:0] {
    KindSigD    = 3'd0,
    KindSigS    = 3'd1,
    KindSigA    = 3'd2,
    KindBody    = 3'd3,
    KindBlkEnd  = 3'd4,
    KindIllegal = 3'd5
  } word_kind_e;

  function automatic logic is_header(opcode_e op);
    return op inside {OpSigD, OpSigS, OpSigA};
  endfunction

  function automatic logic is_block_end(opcode_e op);
    return op inside {OpHalt, OpJmp, OpBr, OpBrLoop, OpCall, OpRet, OpWaitTimer,
                      OpWaitEvent, OpWinReq};
  endfunction

  // Block ends that carry the low bits of their block's signature
  function automatic logic is_tagged(opcode_e op);
    return op inside {OpHalt, OpJmp, OpBr, OpBrLoop, OpCall, OpRet, OpWaitEvent};
  endfunction

  function automatic logic is_waiting(opcode_e op);
    return op inside {OpWaitTimer, OpWaitEvent, OpWinReq};
  endfunction

  function automatic logic is_legal(opcode_e op);
    return !(op inside {OpIllegal0, OpIllegal14, OpIllegal15, OpIllegal16});
  endfunction

  function automatic word_kind_e word_kind(logic [WordW-1:0] word);
    insn_t insn;
    insn = insn_t'(word);
    if (!is_legal(insn.opcode)) return KindIllegal;
    case (insn.opcode)
      OpSigD:  return KindSigD;
      OpSigS:  return KindSigS;
      OpSigA:  return KindSigA;
      default: return is_block_end(insn.opcode) ? KindBlkEnd : KindBody;
    endcase
  endfunction

  // Even parity over the whole word: the XOR of all 32 bits is zero
  function automatic logic parity_ok(logic [WordW-1:0] word);
    return ~^word;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit register space (MOVR and MOVW)
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    SpaceSeq  = 4'd0,
    SpacePhy  = 4'd1,
    SpaceEdge = 4'd2,
    SpacePat  = 4'd3,
    SpaceCfc  = 4'd4,
    SpaceRegs = 4'd5,
    SpaceDce  = 4'd6
  } space_e;

  typedef struct packed {
    space_e      space;
    logic [11:0] index;
  } uaddr_t;

  // PHY setting classes and their selection within SpacePhy
  typedef enum logic [2:0] {
    PhyRdDq   = 3'd0,
    PhyWrDq   = 3'd1,
    PhyWrDqs  = 3'd2,
    PhyRdGate = 3'd3,
    PhyRdVref = 3'd4
  } phy_class_e;

  typedef enum logic [1:0] {
    SelOne  = 2'd0,
    SelLane = 2'd1,
    SelAll  = 2'd2
  } phy_sel_e;

  typedef struct packed {
    phy_class_e cls;
    phy_sel_e   sel;
    logic       unused;
    logic [5:0] index;
  } phy_index_t;

  // SpaceSeq indices
  localparam logic [11:0] SeqIdxEvents = 12'h000;
  localparam logic [11:0] SeqIdxFlags = 12'h001;
  localparam logic [11:0] SeqIdxLoop0 = 12'h004;
  localparam logic [11:0] SeqIdxDepth = 12'h008;

  // SpaceRegs indices (read only)
  localparam logic [11:0] RegsIdxParam0 = 12'h000;
  localparam logic [11:0] RegsIdxCmd = 12'h010;
  localparam logic [11:0] RegsIdxRetryLimit = 12'h011;
  localparam logic [11:0] RegsIdxErrLimit = 12'h012;
  localparam logic [11:0] RegsIdxTrackCfg = 12'h013;

  // SpaceCfc indices (read only); counters at CfcIdxCount0 + class
  localparam logic [11:0] CfcIdxLastClass = 12'h000;
  localparam logic [11:0] CfcIdxLastPc = 12'h001;
  localparam logic [11:0] CfcIdxConsecutive = 12'h002;
  localparam logic [11:0] CfcIdxInPatched = 12'h003;
  localparam logic [11:0] CfcIdxCount0 = 12'h010;

  // SpaceDce indices
  localparam logic [11:0] DceIdxOwed = 12'h000;
  localparam logic [11:0] DceIdxWinKind = 12'h001;
  localparam logic [11:0] DceIdxHold = 12'h002;
  localparam logic [11:0] DceIdxRefreshes = 12'h003;

  // SpacePat indices: configuration, then results of the last group
  localparam logic [11:0] PatIdxMode = 12'h000;
  localparam logic [11:0] PatIdxThreshold = 12'h001;
  localparam logic [11:0] PatIdxMprPattern = 12'h002;
  localparam logic [11:0] PatIdxSeed0 = 12'h010;
  localparam logic [11:0] PatIdxLanePass0 = 12'h020;
  localparam logic [11:0] PatIdxLaneStatus = 12'h028;
  localparam logic [11:0] PatIdxFlags = 12'h029;

  typedef enum logic [1:0] {
    PatMpr    = 2'd0,
    PatPrbs7  = 2'd1,
    PatPrbs15 = 2'd2
  } pat_mode_e;

  // SpaceEdge indices: sweep configuration, per-bit and per-lane results
  localparam logic [11:0] EdgeIdxStartTap = 12'h000;
  localparam logic [11:0] EdgeIdxEndTap = 12'h001;
  localparam logic [11:0] EdgeIdxBursts = 12'h002;
  localparam logic [11:0] EdgeIdxVrefIndex = 12'h003;
  localparam logic [11:0] EdgeIdxLaneMask = 12'h004;
  localparam logic [11:0] EdgeIdxProbeOffset = 12'h005;
  localparam logic [11:0] EdgeIdxBank = 12'h006;
  localparam logic [11:0] EdgeIdxGateOffset = 12'h007;
  localparam logic [11:0] EdgeIdxControl = 12'h008;
  localparam logic [11:0] EdgeIdxMprEntry = 12'h009;
  localparam logic [11:0] EdgeIdxMprExit = 12'h00A;
  localparam logic [11:0] EdgeIdxStatus = 12'h00F;
  localparam logic [11:0] EdgeIdxBit0 = 12'h100;
  localparam logic [11:0] EdgeIdxLane0 = 12'h200;
  localparam logic [11:0] EdgeIdxVrefLane0 = 12'h300;
  localparam logic [11:0] EdgeIdxVrefBit0 = 12'h340;
  localparam logic [11:0] EdgeIdxBitOffset0 = 12'h380;
  localparam logic [11:0] EdgeIdxLaneOffset0 = 12'h3C0;

  // Per-bit sweep result as read through EdgeIdxBit0 + bit
  typedef struct packed {
    logic [12:0] unused;
    logic        found;
    logic        at_last;
    logic        at_zero;
    logic [1:0]  pad_b;
    code_t       right;
    logic [1:0]  pad_a;
    code_t       left;
  } edge_bit_result_t;

  // Per-lane sweep result as read through EdgeIdxLane0 + lane
  typedef struct packed {
    logic [21:0] unused;
    logic        found;
    logic        pad;
    logic        at_last;
    logic        at_zero;
    code_t       tap;
  } edge_lane_result_t;

  // Unit register access: request in cycle t, read data in cycle t+1
  typedef struct packed {
    logic        valid;
    logic        write;
    uaddr_t      addr;
    logic [31:0] wdata;
  } ureg_req_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] rdata;
  } ureg_rsp_t;

  // ---------------------------------------------------------------------------
  // PHY settings
  // ---------------------------------------------------------------------------

  typedef struct packed {
    code_t [MaxBits-1:0]  rd_dq;
    code_t [MaxBits-1:0]  wr_dq;
    code_t [MaxLanes-1:0] wr_dqs;
    code_t [MaxLanes-1:0] rd_gate;
    code_t [MaxLanes-1:0] rd_vref;
  } phy_set_t;

  typedef struct packed {
    logic [MaxBits-1:0]  rd_dq;
    logic [MaxBits-1:0]  wr_dq;
    logic [MaxLanes-1:0] wr_dqs;
    logic [MaxLanes-1:0] rd_gate;
    logic [MaxLanes-1:0] rd_vref;
  } phy_mask_t;

  // Vector write into the live settings: every masked code takes its value
  typedef struct packed {
    logic      valid;
    phy_mask_t mask;
    phy_set_t  value;
  } phy_wr_t;

  // ---------------------------------------------------------------------------
  // Control-flow checker interface
  // ---------------------------------------------------------------------------

  // One word as it leaves decode for execute
  typedef struct packed {
    logic               valid;
    logic [PcW-1:0]     pc;
    logic [WordW-1:0]   word;
    logic               redirect;
    logic [BlkOffW-1:0] redirect_offset;
    logic [SigW-1:0]    redirect_sig;
  } cfc_word_t;

  // Execute-stage events
  typedef struct packed {
    logic              blk_end;
    logic              taken;
    logic              call;
    logic              ret;
    logic              wait_begin;
    logic              wait_end;
    logic              waiting;
    logic              bounded_wait;
    logic              stall;
    logic              vector;
    logic              buf_write;
    logic              buf_overflow;
    logic              job_end;
    logic              commit_arm;
    logic [DepthW-1:0] depth;
    logic [PcW-1:0]    pc;
  } cfc_exec_t;

  typedef enum logic [3:0] {
    ErrNone      = 4'd0,
    ErrSignature = 4'd1,
    ErrEnterExit = 4'd2,
    ErrBlockLen  = 4'd3,
    ErrTimeout   = 4'd4,
    ErrStack     = 4'd5,
    ErrParity    = 4'd6,
    ErrIllegal   = 4'd7,
    ErrWindow    = 4'd8,
    ErrCapture   = 4'd9,
    ErrDfi       = 4'd10,
    ErrRefresh   = 4'd11,
    ErrAbort     = 4'd12
  } err_class_e;

  localparam int unsigned NumErrClasses = 13;

  // Checker faults are the control-flow classes; the rest never cause a fallback
  function automatic logic is_cf_fault(err_class_e cls);
    return cls inside {ErrSignature, ErrEnterExit, ErrBlockLen, ErrTimeout, ErrStack,
                       ErrParity, ErrIllegal, ErrWindow};
  endfunction

  typedef struct packed {
    logic       valid;
    err_class_e cls;
  } err_t;

  typedef struct packed {
    logic [NumErrClasses-1:0][ErrCntW-1:0] count;
    err_class_e                            first_cls;
    logic [PcW-1:0]                        first_pc;
    err_class_e                            last_cls;
    logic [PcW-1:0]                        last_pc;
    logic                                  logged;
  } cfc_stat_t;

  // ---------------------------------------------------------------------------
  // Patch CAM
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic               valid;
    logic [RomAw-1:0]   rom_addr;
    logic [OvlAw-1:0]   ovl_offset;
    logic [BlkOffW-1:0] blk_offset;
    logic [SigW-1:0]    src_sig;
  } cam_entry_t;

  typedef struct packed {
    logic               hit;
    logic [OvlAw-1:0]   ovl_offset;
    logic [BlkOffW-1:0] blk_offset;
    logic [SigW-1:0]    src_sig;
  } cam_result_t;

  typedef enum logic [3:0] {
    PatchIdle     = 4'd0,
    PatchVerify   = 4'd1,
    PatchPending  = 4'd2,
    PatchActive   = 4'd3,
    PatchRejected = 4'd4,
    PatchFallback = 4'd5
  } patch_state_e;

  // Patch manager event pulses
  localparam int unsigned PatchEvVerified = 0;
  localparam int unsigned PatchEvRejected = 1;
  localparam int unsigned PatchEvSwapped = 2;
  localparam int unsigned PatchEvFallback = 3;

  typedef enum logic [3:0] {
    RejNone      = 4'd0,
    RejCrc       = 4'd1,
    RejRomId     = 4'd2,
    RejVersion   = 4'd3,
    RejOffset    = 4'd4,
    RejDupAddr   = 4'd5,
    RejProtected = 4'd6,
    RejSize      = 4'd7
  } patch_reject_e;

  // ---------------------------------------------------------------------------
  // DFI
  // ---------------------------------------------------------------------------

  // One DFI command phase, DDR4 pins as the controller drives them
  typedef struct packed {
    logic        cs_n;
    logic        act_n;
    logic [17:0] address;
    logic [1:0]  bg;
    logic [1:0]  ba;
    logic        cke;
    logic        odt;
    logic        reset_n;
  } dfi_cmd_t;

  localparam dfi_cmd_t DfiDeselect = '{
      cs_n: 1'b1,
      act_n: 1'b1,
      address: 18'h3FFFF,
      bg: 2'b00,
      ba: 2'b00,
      cke: 1'b1,
      odt: 1'b0,
      reset_n: 1'b1
  };

  // Address bits 16, 15 and 14 carry RAS_n, CAS_n and WE_n when act_n is high
  localparam int unsigned AddrRasN = 16;
  localparam int unsigned AddrCasN = 15;
  localparam int unsigned AddrWeN = 14;
  localparam int unsigned AddrAp = 10;

  // ---------------------------------------------------------------------------
  // Command engine interface
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    DceMrs     = 4'd0,
    DceAct     = 4'd1,
    DcePre     = 4'd2,
    DcePreAll  = 4'd3,
    DceRef     = 4'd4,
    DceHoldSet = 4'd5,
    DceHoldClr = 4'd6,
    DceGrpRd   = 4'd7,
    DceGrpWr   = 4'd8,
    DceGrpMpr  = 4'd9,
    DceGrpLvl  = 4'd10,
    DceRelease = 4'd11
  } dce_op_e;

  // Mode-register value bits that an MRS request carries in arg
  localparam int unsigned MrValueW = 14;

  // One queued command request; arg is the MR value, the row, or the burst count
  typedef struct packed {
    logic        valid;
    dce_op_e     op;
    logic [2:0]  mr;
    logic [3:0]  bank;
    logic [17:0] arg;
  } dce_req_t;

  typedef struct packed {
    logic        valid;
    win_kind_e   kind;
    logic [15:0] bound;
  } win_req_t;

  typedef struct packed {
    logic valid;
    logic granted;
  } win_done_t;

  typedef enum logic [1:0] {
    DescRead  = 2'd0,
    DescMpr   = 2'd1,
    DescLevel = 2'd2,
    DescWrite = 2'd3
  } desc_kind_e;

  // One descriptor per training burst or leveling pulse, in issue order
  typedef struct packed {
    logic       valid;
    desc_kind_e kind;
    logic       first;
    logic       last;
  } desc_t;

  // ---------------------------------------------------------------------------
  // Pattern and compare results
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                valid;
    logic [MaxBits-1:0]  bit_pass;
    logic [MaxLanes-1:0] lane_pass;
    logic                all_pass;
    logic                any_pass;
  } grp_result_t;

  // ---------------------------------------------------------------------------
  // Register bus toward the patch manager and the result RAM window
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic             valid;
    logic             write;
    logic [SubAw-1:0] addr;
    logic [31:0]      wdata;
  } sub_req_t;

  typedef struct packed {
    logic        ready;
    logic        err;
    logic [31:0] rdata;
  } sub_rsp_t;

  // Write buffer entry kinds
  typedef enum logic [1:0] {
    WbRam    = 2'd0,
    WbStatus = 2'd1,
    WbIrq    = 2'd2
  } wb_kind_e;

  typedef struct packed {
    logic             valid;
    wb_kind_e         kind;
    logic [ResAw-1:0] addr;
    logic [31:0]      data;
  } wb_wr_t;

  typedef struct packed {
    logic             valid;
    logic [ResAw-1:0] addr;
  } wb_rd_t;

  typedef struct packed {
    logic        valid;
    wb_kind_e    kind;
    logic [31:0] data;
  } stat_wr_t;

  // ---------------------------------------------------------------------------
  // Firmware configuration
  // ---------------------------------------------------------------------------

  // Command engine timing in DFI cycles
  typedef struct packed {
    logic [7:0]  t_rcd;
    logic [7:0]  t_rp;
    logic [7:0]  t_ras;
    logic [9:0]  t_rfc;
    logic [15:0] t_refi;
    logic [3:0]  t_ccd_s;
    logic [3:0]  t_ccd_l;
    logic [5:0]  t_wtr_s;
    logic [5:0]  t_wtr_l;
    logic [5:0]  t_rtw;
    logic [5:0]  t_rtp;
    logic [5:0]  t_wr;
    logic [5:0]  t_mod;
    logic [5:0]  t_mrd;
    logic [5:0]  t_wlmrd;
    logic [5:0]  t_wlo;
    logic [3:0]  settle;
    logic [1:0]  cmd_phase;
    logic [3:0]  ref_owed_limit;
    logic [7:0]  capture_timeout;
    logic [16:0] train_row;
    logic [3:0]  train_bank;
  } dce_cfg_t;

  typedef struct packed {
    logic [TimerW-1:0] interval;
    logic [15:0]       grant_bound;
    logic [7:0]        probe_bursts;
    logic [3:0]        hysteresis;
    logic              enable;
  } track_cfg_t;

  typedef struct packed {
    logic [TimeoutW-1:0] timeout;
    logic [WaitW-1:0]    wait_limit;
    logic [7:0]          retry_limit;
    logic [7:0]          err_limit;
  } cfc_cfg_t;

endpackage
