// APB register offsets and fields of cpt_top

localparam logic [15:0] RegId = 16'h000;
localparam logic [15:0] RegHwcfg = 16'h004;
localparam logic [15:0] RegCtrl = 16'h008;
localparam logic [15:0] RegCmd = 16'h00C;
localparam logic [15:0] RegStatus = 16'h010;
localparam logic [15:0] RegIrqStatus = 16'h014;
localparam logic [15:0] RegIrqEnable = 16'h018;
localparam logic [15:0] RegUcodeIrq = 16'h01C;
localparam logic [15:0] RegRetryLimit = 16'h020;
localparam logic [15:0] RegErrLimit = 16'h024;
localparam logic [15:0] RegCfcTimeout = 16'h028;
localparam logic [15:0] RegWaitLimit = 16'h02C;
localparam logic [15:0] RegTrackInterval = 16'h030;
localparam logic [15:0] RegTrackGrantBound = 16'h034;
localparam logic [15:0] RegTrackProbeBursts = 16'h038;
localparam logic [15:0] RegTrackHysteresis = 16'h03C;
localparam logic [15:0] RegTrackSkipCount = 16'h040;
localparam logic [15:0] RegWinCount = 16'h044;
localparam logic [15:0] RegWinLenMax = 16'h048;
localparam logic [15:0] RegWinLenLast = 16'h04C;
localparam logic [15:0] RegTRcd = 16'h080;
localparam logic [15:0] RegTRp = 16'h084;
localparam logic [15:0] RegTRas = 16'h088;
localparam logic [15:0] RegTRfc = 16'h08C;
localparam logic [15:0] RegTRefi = 16'h090;
localparam logic [15:0] RegTCcdS = 16'h094;
localparam logic [15:0] RegTCcdL = 16'h098;
localparam logic [15:0] RegTWtrS = 16'h09C;
localparam logic [15:0] RegTWtrL = 16'h0A0;
localparam logic [15:0] RegTRtw = 16'h0A4;
localparam logic [15:0] RegTRtp = 16'h0A8;
localparam logic [15:0] RegTWr = 16'h0AC;
localparam logic [15:0] RegTMod = 16'h0B0;
localparam logic [15:0] RegTMrd = 16'h0B4;
localparam logic [15:0] RegTWlmrd = 16'h0B8;
localparam logic [15:0] RegTWlo = 16'h0BC;
localparam logic [15:0] RegSettle = 16'h0C0;
localparam logic [15:0] RegCmdPhase = 16'h0C4;
localparam logic [15:0] RegRefOwedLimit = 16'h0C8;
localparam logic [15:0] RegCaptureTimeout = 16'h0CC;
localparam logic [15:0] RegTrainRow = 16'h0D0;
localparam logic [15:0] RegTrainBank = 16'h0D4;
localparam logic [15:0] RegParam0 = 16'h100;
localparam logic [15:0] RegErrCount0 = 16'h200;
localparam logic [15:0] RegErrFirst = 16'h240;
localparam logic [15:0] RegErrLast = 16'h244;
localparam logic [15:0] RegRdDq0 = 16'h400;
localparam logic [15:0] RegWrDq0 = 16'h4A0;
localparam logic [15:0] RegWrDqs0 = 16'h540;
localparam logic [15:0] RegRdGate0 = 16'h560;
localparam logic [15:0] RegRdVref0 = 16'h580;
localparam logic [15:0] RegPatchBase = 16'h1000;
localparam logic [15:0] RegResultBase = 16'h2000;

localparam logic [15:0] PatchCtrl = 16'h1000;
localparam logic [15:0] PatchStatus = 16'h1004;
localparam logic [15:0] PatchVersion = 16'h1008;
localparam logic [15:0] PatchRomId = 16'h100C;
localparam logic [15:0] PatchWords = 16'h1010;
localparam logic [15:0] PatchCrc = 16'h1014;
localparam logic [15:0] PatchActiveVersion = 16'h1018;
localparam logic [15:0] PatchCrcSeen = 16'h101C;
localparam logic [15:0] PatchCamLo0 = 16'h1100;
localparam logic [15:0] PatchCamHi0 = 16'h1104;
localparam logic [15:0] PatchImage0 = 16'h1800;

// Interrupt causes
localparam int unsigned IrqJobDone = 0;
localparam int unsigned IrqJobFailed = 1;
localparam int unsigned IrqFatal = 2;
localparam int unsigned IrqChecker = 3;
localparam int unsigned IrqPatchVerified = 4;
localparam int unsigned IrqPatchRejected = 5;
localparam int unsigned IrqPatchSwapped = 6;
localparam int unsigned IrqPatchFallback = 7;
localparam int unsigned IrqTrackSkip = 8;
localparam int unsigned IrqRefOwed = 9;
localparam int unsigned IrqCaptureErr = 10;
localparam int unsigned IrqDfiErr = 11;
localparam int unsigned NumIrqCauses = 12;

// STATUS fields
localparam int unsigned StatusHalted = 16;
localparam int unsigned StatusWinHeld = 19;

// PATCH_STATUS fields
localparam int unsigned PatchStateIdle = 0;
localparam int unsigned PatchStateVerifying = 1;
localparam int unsigned PatchStatePending = 2;
localparam int unsigned PatchStateActive = 3;
localparam int unsigned PatchStateRejected = 4;
localparam int unsigned PatchStateFallback = 5;
