// Register map of fn_npu for the top-level testbenches, included in the body of each

// Global registers
localparam logic [11:0] RegId = 12'h000;
localparam logic [11:0] RegVersion = 12'h004;
localparam logic [11:0] RegRunCtrl = 12'h008;
localparam logic [11:0] RegRunCfg = 12'h00C;
localparam logic [11:0] RegMaxTokens = 12'h010;
localparam logic [11:0] RegEosId = 12'h014;
localparam logic [11:0] RegHistBaseLo = 12'h018;
localparam logic [11:0] RegHistBaseHi = 12'h01C;
localparam logic [11:0] RegHistSizeLog2 = 12'h020;
localparam logic [11:0] RegPromptLen = 12'h024;
localparam logic [11:0] RegCommitted = 12'h028;
localparam logic [11:0] RegGenerated = 12'h02C;
localparam logic [11:0] RegStatus = 12'h030;
localparam logic [11:0] RegIrqStatus = 12'h034;
localparam logic [11:0] RegIrqEnable = 12'h038;
localparam logic [11:0] RegCtxAbort = 12'h03C;
localparam logic [11:0] RegPerfCtrl = 12'h040;
localparam logic [11:0] RegLastRestart = 12'h044;
localparam logic [11:0] RegCyclesLo = 12'h050;
localparam logic [11:0] RegMacBusyLo = 12'h058;
localparam logic [11:0] RegWeightsLo = 12'h060;
localparam logic [11:0] RegCbReadsLo = 12'h068;
localparam logic [11:0] RegAccepted = 12'h070;
localparam logic [11:0] RegRejected = 12'h074;
localparam logic [11:0] RegSquashes = 12'h078;
localparam logic [11:0] RegSteps = 12'h07C;
localparam logic [11:0] RegSampleCtrl = 12'h0A0;
localparam logic [11:0] RegSampleSeedLo = 12'h0A4;
localparam logic [11:0] RegSampleSeedHi = 12'h0A8;
localparam logic [11:0] RegSampleInvTemp = 12'h0AC;
localparam logic [11:0] RegTreeShape = 12'h0B0;

// Context registers, as offsets into the bank of each context
localparam logic [11:0] CtxBank[2] = '{12'h200, 12'h400};
localparam logic [11:0] CtxProgBaseLo = 12'h000;
localparam logic [11:0] CtxProgBaseHi = 12'h004;
localparam logic [11:0] CtxProgLen = 12'h008;
localparam logic [11:0] CtxArm = 12'h00C;
localparam logic [11:0] CtxLsize0 = 12'h010;
localparam logic [11:0] CtxLsize1 = 12'h014;
localparam logic [11:0] CtxKvBaseLo = 12'h020;
localparam logic [11:0] CtxKvBaseHi = 12'h024;
localparam logic [11:0] CtxKvCapLog2 = 12'h028;
localparam logic [11:0] CtxKvSeedLen = 12'h02C;
localparam logic [11:0] CtxKvLen = 12'h030;
localparam logic [11:0] CtxTbWinBase = 12'h034;
localparam logic [11:0] CtxTbWinLimit = 12'h038;
localparam logic [11:0] CtxBase2Lo = 12'h040;
localparam logic [11:0] CtxWdogLimit = 12'h070;
localparam logic [11:0] CtxRetryBudget = 12'h074;
localparam logic [11:0] CtxFaultInfo = 12'h078;
localparam logic [11:0] CtxFaultAddrLo = 12'h07C;
localparam logic [11:0] CtxFaultAddrHi = 12'h080;
localparam logic [11:0] CtxStatus = 12'h084;
localparam logic [11:0] CtxSquashFaults = 12'h088;
localparam logic [11:0] CtxRotN = 12'h090;
localparam logic [11:0] CtxRotUpper = 12'h094;

// Fixed and reset values
localparam logic [31:0] IdValue = 32'h464E_5055;
localparam logic [31:0] VersionValue = 32'h0001_0000;
localparam logic [31:0] InvTempReset = 32'h3F80_0000;
localparam logic [31:0] TreeShapeReset = 32'h0000_0001;
localparam logic [31:0] CtxStatusReset = 32'h007C_0000;

// IRQ_STATUS bits
localparam int unsigned IrqDone = 0;
localparam int unsigned IrqFault0 = 1;
localparam int unsigned IrqFault1 = 2;
localparam int unsigned IrqParked0 = 3;
localparam int unsigned IrqParked1 = 4;
localparam int unsigned IrqArmTaken0 = 6;

// Context states
localparam int unsigned StateIdle = 0;
localparam int unsigned StateRunning = 1;
localparam int unsigned StateSquashing = 2;
localparam int unsigned StateFaulted = 3;
localparam int unsigned StateParked = 4;

// Fault causes
localparam int unsigned CauseIllegalOpcode = 1;
localparam int unsigned CauseWatchdog = 9;
localparam int unsigned CauseSlverr = 10;
localparam int unsigned CauseDecerr = 11;
localparam int unsigned CauseHistoryWrite = 12;
localparam int unsigned CauseHostAbort = 13;

// RUN_CFG modes
localparam int unsigned ModeTarget = 0;
localparam int unsigned ModeSeq = 1;
localparam int unsigned ModeParallel = 2;

// Cycles from the last write response of a squash to the restarted step's first issue
localparam int unsigned RestartBudget = 100;

// Wait and signal mask bits of the queues
localparam logic [3:0] MaskNone = 4'b0000;
localparam logic [3:0] MaskLd = 4'b0001;
localparam logic [3:0] MaskCmp = 4'b0100;
localparam logic [3:0] MaskSt = 4'b1000;
