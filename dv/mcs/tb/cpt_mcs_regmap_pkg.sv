// Scheduler register map for the testbench, typed from the specification

package cpt_mcs_regmap_pkg;

  typedef logic [11:0] reg_addr_t;
  typedef logic [31:0] reg_data_t;

  // Offsets
  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegCtrl = 12'h004;
  localparam reg_addr_t RegStatus = 12'h008;
  localparam reg_addr_t RegIrqStatus = 12'h00C;
  localparam reg_addr_t RegIrqEnable = 12'h010;
  localparam reg_addr_t RegTim0 = 12'h020;
  localparam reg_addr_t RegTim1 = 12'h024;
  localparam reg_addr_t RegTim2 = 12'h028;
  localparam reg_addr_t RegTim3 = 12'h02C;
  localparam reg_addr_t RegTim4 = 12'h030;
  localparam reg_addr_t RegPhase = 12'h034;
  localparam reg_addr_t RegDfiTiming = 12'h038;
  localparam reg_addr_t RegRdTimeout = 12'h03C;
  localparam reg_addr_t RegPolicy = 12'h040;
  localparam reg_addr_t RegAgeLimit = 12'h044;
  localparam reg_addr_t RegRefCtrl = 12'h048;
  localparam reg_addr_t RegZqInterval = 12'h04C;
  localparam reg_addr_t RegWinLimit = 12'h050;
  localparam reg_addr_t RegScrubInterval = 12'h054;
  localparam reg_addr_t RegScrubStart = 12'h058;
  localparam reg_addr_t RegScrubEnd = 12'h05C;
  localparam reg_addr_t RegEccInj = 12'h060;
  localparam reg_addr_t RegEccInjData = 12'h064;
  localparam reg_addr_t RegEccInjCheck = 12'h068;
  localparam reg_addr_t RegEccClear = 12'h06C;
  localparam reg_addr_t RegCeCount = 12'h070;
  localparam reg_addr_t RegUeCount = 12'h074;
  localparam reg_addr_t RegCeFirstAddr = 12'h080;
  localparam reg_addr_t RegCeFirstInfo = 12'h084;
  localparam reg_addr_t RegCeLastAddr = 12'h088;
  localparam reg_addr_t RegCeLastInfo = 12'h08C;
  localparam reg_addr_t RegUeFirstAddr = 12'h090;
  localparam reg_addr_t RegUeFirstInfo = 12'h094;
  localparam reg_addr_t RegUeLastAddr = 12'h098;
  localparam reg_addr_t RegUeLastInfo = 12'h09C;
  localparam reg_addr_t RegCmdqArg = 12'h0A0;
  localparam reg_addr_t RegCmdqPush = 12'h0A4;
  localparam reg_addr_t RegCmdqStatus = 12'h0A8;
  localparam reg_addr_t RegPerfClear = 12'h100;
  localparam reg_addr_t RegReads = 12'h104;
  localparam reg_addr_t RegWrites = 12'h108;
  localparam reg_addr_t RegForwards = 12'h10C;
  localparam reg_addr_t RegRowHits = 12'h110;
  localparam reg_addr_t RegRowMisses = 12'h114;
  localparam reg_addr_t RegRowConflicts = 12'h118;
  localparam reg_addr_t RegRefCount = 12'h11C;
  localparam reg_addr_t RegRefTicks = 12'h120;
  localparam reg_addr_t RegWindows = 12'h124;
  localparam reg_addr_t RegMaxRdLatency = 12'h128;
  localparam reg_addr_t RegDecodeErrors = 12'h12C;
  localparam reg_addr_t RegRefLateCount = 12'h130;
  localparam reg_addr_t RegRdTimeouts = 12'h134;
  localparam reg_addr_t RegScrubs = 12'h138;
  localparam reg_addr_t RegPoisoned = 12'h13C;

  typedef enum logic [1:0] {
    AccessRw,
    AccessRo,
    AccessWo,
    AccessW1c
  } reg_access_e;

  typedef struct packed {
    reg_addr_t   offset;
    reg_access_e access;
    reg_data_t   reset;
    reg_data_t   mask;
  } reg_info_t;

  // Every register with its reset value and implemented bits. Registers for
  // which the specification gives no reset value carry mask 0, so a reset
  // check skips them.
  localparam int NumRegs = 54;
  localparam reg_info_t RegTable[NumRegs] = '{
      '{RegId, AccessRo, 32'h4D43_5331, 32'hFFFF_FFFF},
      '{RegCtrl, AccessRw, 32'h0000_0106, 32'h0000_01FF},
      '{RegStatus, AccessRo, 32'h0, 32'h0},
      '{RegIrqStatus, AccessW1c, 32'h0, 32'h0},
      '{RegIrqEnable, AccessRw, 32'h0, 32'h0000_07FF},
      '{RegTim0, AccessRw, 32'h130D_0606, 32'h7F7F_3F3F},
      '{RegTim1, AccessRw, 32'h0421_0921, 32'h0F77_3FFF},
      '{RegTim2, AccessRw, 32'h0408_060B, 32'h1F1F_1F3F},
      '{RegTim3, AccessRw, 32'h2007_208C, 32'h7F3F_F3FF},
      '{RegTim4, AccessRw, 32'h0080_0C30, 32'h03FF_FFFF},
      '{RegPhase, AccessRw, 32'h0000_0021, 32'h0000_0333},
      '{RegDfiTiming, AccessRw, 32'h0010_0E04, 32'h073F_1F1F},
      '{RegRdTimeout, AccessRw, 32'h0000_0040, 32'h0000_00FF},
      '{RegPolicy, AccessRw, 32'h0040_040C, 32'h00FF_1F1F},
      '{RegAgeLimit, AccessRw, 32'h0000_0100, 32'h0000_FFFF},
      '{RegRefCtrl, AccessRw, 32'h0000_0004, 32'h0000_000F},
      '{RegZqInterval, AccessRw, 32'h0006_1A80, 32'h00FF_FFFF},
      '{RegWinLimit, AccessRw, 32'h0004_0000, 32'h00FF_FFFF},
      '{RegScrubInterval, AccessRw, 32'h0000_1000, 32'h00FF_FFFF},
      '{RegScrubStart, AccessRw, 32'h0, 32'h0FFF_FFFF},
      '{RegScrubEnd, AccessRw, 32'h07FF_FFFF, 32'h0FFF_FFFF},
      '{RegEccInj, AccessRw, 32'h0, 32'h0000_0073},
      '{RegEccInjData, AccessRw, 32'h0, 32'hFFFF_FFFF},
      '{RegEccInjCheck, AccessRw, 32'h0, 32'h0000_00FF},
      '{RegEccClear, AccessWo, 32'h0, 32'h0},
      '{RegCeCount, AccessRo, 32'h0, 32'h0},
      '{RegUeCount, AccessRo, 32'h0, 32'h0},
      '{RegCeFirstAddr, AccessRo, 32'h0, 32'h0},
      '{RegCeFirstInfo, AccessRo, 32'h0, 32'h0},
      '{RegCeLastAddr, AccessRo, 32'h0, 32'h0},
      '{RegCeLastInfo, AccessRo, 32'h0, 32'h0},
      '{RegUeFirstAddr, AccessRo, 32'h0, 32'h0},
      '{RegUeFirstInfo, AccessRo, 32'h0, 32'h0},
      '{RegUeLastAddr, AccessRo, 32'h0, 32'h0},
      '{RegUeLastInfo, AccessRo, 32'h0, 32'h0},
      '{RegCmdqArg, AccessRw, 32'h0, 32'h00FF_FFFF},
      '{RegCmdqPush, AccessWo, 32'h0, 32'h0},
      '{RegCmdqStatus, AccessRo, 32'h0, 32'h0},
      '{RegPerfClear, AccessWo, 32'h0, 32'h0},
      '{RegReads, AccessRo, 32'h0, 32'h0},
      '{RegWrites, AccessRo, 32'h0, 32'h0},
      '{RegForwards, AccessRo, 32'h0, 32'h0},
      '{RegRowHits, AccessRo, 32'h0, 32'h0},
      '{RegRowMisses, AccessRo, 32'h0, 32'h0},
      '{RegRowConflicts, AccessRo, 32'h0, 32'h0},
      '{RegRefCount, AccessRo, 32'h0, 32'h0},
      '{RegRefTicks, AccessRo, 32'h0, 32'h0},
      '{RegWindows, AccessRo, 32'h0, 32'h0},
      '{RegMaxRdLatency, AccessRo, 32'h0, 32'h0},
      '{RegDecodeErrors, AccessRo, 32'h0, 32'h0},
      '{RegRefLateCount, AccessRo, 32'h0, 32'h0},
      '{RegRdTimeouts, AccessRo, 32'h0, 32'h0},
      '{RegScrubs, AccessRo, 32'h0, 32'h0},
      '{RegPoisoned, AccessRo, 32'h0, 32'h0}
  };

  // CTRL bits
  localparam int CtrlInitDone = 0;
  localparam int CtrlRefEn = 1;
  localparam int CtrlZqEn = 2;
  localparam int CtrlScrubEn = 3;
  localparam int CtrlScrubOnCe = 4;
  localparam int CtrlPageClosed = 5;
  localparam int CtrlMapStream = 6;
  localparam int CtrlMapHash = 7;
  localparam int CtrlRows128k = 8;
  localparam reg_data_t CtrlReset = 32'h0000_0106;

  // STATUS fields
  localparam int StatusIdle = 0;
  localparam int StatusPhymstrAck = 1;
  localparam int StatusPhyupdAck = 2;
  localparam int StatusCmdqBusy = 3;
  localparam int StatusResync = 4;
  localparam int StatusDirWrite = 5;
  localparam int StatusHold = 6;
  localparam int StatusRdEntriesLsb = 8;
  localparam int StatusWrEntriesLsb = 16;
  localparam int StatusCreditLsb = 24;

  // Interrupt causes, one bit each in IRQ_STATUS and IRQ_ENABLE
  localparam int IrqDecodeErrBit = 0;
  localparam int IrqEccCeBit = 1;
  localparam int IrqEccUeBit = 2;
  localparam int IrqPoisonBit = 3;
  localparam int IrqRdTimeoutBit = 4;
  localparam int IrqRdSpuriousBit = 5;
  localparam int IrqRefreshLateBit = 6;
  localparam int IrqWinLimitBit = 7;
  localparam int IrqCmdqDoneBit = 8;
  localparam int IrqCmdqErrBit = 9;
  localparam int IrqScrubPassBit = 10;
  localparam int NumIrqCauses = 11;

  // Timing register field positions
  localparam int Tim0RcdLsb = 0;
  localparam int Tim0RpLsb = 8;
  localparam int Tim0RasLsb = 16;
  localparam int Tim0RcLsb = 24;
  localparam int Tim1RrdSLsb = 0;
  localparam int Tim1RrdLLsb = 4;
  localparam int Tim1FawLsb = 8;
  localparam int Tim1CcdSLsb = 16;
  localparam int Tim1CcdLLsb = 20;
  localparam int Tim1RtpLsb = 24;
  localparam int Tim2WrLsb = 0;
  localparam int Tim2WtrSLsb = 8;
  localparam int Tim2WtrLLsb = 16;
  localparam int Tim2RtwLsb = 24;
  localparam int Tim3RfcLsb = 0;
  localparam int Tim3MrdLsb = 12;
  localparam int Tim3ModLsb = 16;
  localparam int Tim3ZqcsLsb = 24;
  localparam int Tim4RefiLsb = 0;
  localparam int Tim4ZqclLsb = 16;
  localparam int PhaseRowLsb = 0;
  localparam int PhaseRdLsb = 4;
  localparam int PhaseWrLsb = 8;
  localparam int DfiWrDelayLsb = 0;
  localparam int DfiRdenDelayLsb = 8;
  localparam int DfiRdLatencyLsb = 16;
  localparam int DfiRdSlackLsb = 24;
  localparam int PolicyWrHighLsb = 0;
  localparam int PolicyWrLowLsb = 8;
  localparam int PolicyPageIdleLsb = 16;

  // ECC injection and log records
  localparam int EccInjEnable = 0;
  localparam int EccInjContinuous = 1;
  localparam int EccInjBeatLsb = 4;
  localparam int EccInfoValid = 31;
  localparam int EccInfoBeatLsb = 8;
  localparam int EccInfoSyndromeLsb = 0;

  // Firmware queue
  typedef enum logic [3:0] {
    OpNop    = 4'd0,
    OpMrs    = 4'd1,
    OpZqcl   = 4'd2,
    OpPrea   = 4'd3,
    OpRef    = 4'd4,
    OpWait   = 4'd5,
    OpResetN = 4'd6,
    OpCke    = 4'd7
  } cmdq_op_e;

  localparam int CmdqPushOpLsb = 0;
  localparam int CmdqPushMrLsb = 4;
  localparam int CmdqStatusCountLsb = 0;
  localparam int CmdqStatusBusy = 4;
  localparam int CmdqStatusCke = 5;
  localparam int CmdqStatusResetN = 6;
  localparam int CmdqEntries = 8;

  function automatic reg_data_t cmdq_push_word(cmdq_op_e op, int unsigned mr = 0);
    return reg_data_t'(op) << CmdqPushOpLsb | reg_data_t'(mr[2:0]) << CmdqPushMrLsb;
  endfunction

  function automatic string reg_name(reg_addr_t offset);
    /*verilator no_inline_task*/
    case (offset)
      RegId: return "ID";
      RegCtrl: return "CTRL";
      RegStatus: return "STATUS";
      RegIrqStatus: return "IRQ_STATUS";
      RegIrqEnable: return "IRQ_ENABLE";
      RegTim0: return "TIM0";
      RegTim1: return "TIM1";
      RegTim2: return "TIM2";
      RegTim3: return "TIM3";
      RegTim4: return "TIM4";
      RegPhase: return "PHASE";
      RegDfiTiming: return "DFI_TIMING";
      RegRdTimeout: return "RD_TIMEOUT";
      RegPolicy: return "POLICY";
      RegAgeLimit: return "AGE_LIMIT";
      RegRefCtrl: return "REF_CTRL";
      RegZqInterval: return "ZQ_INTERVAL";
      RegWinLimit: return "WIN_LIMIT";
      RegScrubInterval: return "SCRUB_INTERVAL";
      RegScrubStart: return "SCRUB_START";
      RegScrubEnd: return "SCRUB_END";
      RegEccInj: return "ECC_INJ";
      RegEccInjData: return "ECC_INJ_DATA";
      RegEccInjCheck: return "ECC_INJ_CHECK";
      RegEccClear: return "ECC_CLEAR";
      RegCeCount: return "CE_COUNT";
      RegUeCount: return "UE_COUNT";
      RegCeFirstAddr: return "CE_FIRST_ADDR";
      RegCeFirstInfo: return "CE_FIRST_INFO";
      RegCeLastAddr: return "CE_LAST_ADDR";
      RegCeLastInfo: return "CE_LAST_INFO";
      RegUeFirstAddr: return "UE_FIRST_ADDR";
      RegUeFirstInfo: return "UE_FIRST_INFO";
      RegUeLastAddr: return "UE_LAST_ADDR";
      RegUeLastInfo: return "UE_LAST_INFO";
      RegCmdqArg: return "CMDQ_ARG";
      RegCmdqPush: return "CMDQ_PUSH";
      RegCmdqStatus: return "CMDQ_STATUS";
      RegPerfClear: return "PERF_CLEAR";
      RegReads: return "READS";
      RegWrites: return "WRITES";
      RegForwards: return "FORWARDS";
      RegRowHits: return "ROW_HITS";
      RegRowMisses: return "ROW_MISSES";
      RegRowConflicts: return "ROW_CONFLICTS";
      RegRefCount: return "REF_COUNT";
      RegRefTicks: return "REF_TICKS";
      RegWindows: return "WINDOWS";
      RegMaxRdLatency: return "MAX_RD_LATENCY";
      RegDecodeErrors: return "DECODE_ERRORS";
      RegRefLateCount: return "REF_LATE_COUNT";
      RegRdTimeouts: return "RD_TIMEOUTS";
      RegScrubs: return "SCRUBS";
      RegPoisoned: return "POISONED";
      default: return $sformatf("0x%03h", offset);
    endcase
  endfunction

endpackage
