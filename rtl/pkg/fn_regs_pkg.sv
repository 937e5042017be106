// Register map of the Felting-NPU AXI4-Lite port
package fn_regs_pkg;

  import fn_pkg::*;

  localparam int unsigned RegAddrW = 12;
  typedef logic [RegAddrW-1:0] reg_addr_t;

  localparam logic [31:0] IdValue = 32'h464E_5055;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Global registers
  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegVersion = 12'h004;
  localparam reg_addr_t RegRunCtrl = 12'h008;
  localparam reg_addr_t RegRunCfg = 12'h00C;
  localparam reg_addr_t RegMaxTokens = 12'h010;
  localparam reg_addr_t RegEosId = 12'h014;
  localparam reg_addr_t RegHistBaseLo = 12'h018;
  localparam reg_addr_t RegHistBaseHi = 12'h01C;
  localparam reg_addr_t RegHistSizeLog2 = 12'h020;
  localparam reg_addr_t RegPromptLen = 12'h024;
  localparam reg_addr_t RegCommitted = 12'h028;
  localparam reg_addr_t RegGenerated = 12'h02C;
  localparam reg_addr_t RegStatus = 12'h030;
  localparam reg_addr_t RegIrqStatus = 12'h034;
  localparam reg_addr_t RegIrqEnable = 12'h038;
  localparam reg_addr_t RegCtxAbort = 12'h03C;
  localparam reg_addr_t RegPerfCtrl = 12'h040;
  localparam reg_addr_t RegLastRestart = 12'h044;
  localparam reg_addr_t RegCyclesLo = 12'h050;
  localparam reg_addr_t RegCyclesHi = 12'h054;
  localparam reg_addr_t RegMacBusyLo = 12'h058;
  localparam reg_addr_t RegMacBusyHi = 12'h05C;
  localparam reg_addr_t RegWeightsLo = 12'h060;
  localparam reg_addr_t RegWeightsHi = 12'h064;
  localparam reg_addr_t RegCbReadsLo = 12'h068;
  localparam reg_addr_t RegCbReadsHi = 12'h06C;
  localparam reg_addr_t RegAccepted = 12'h070;
  localparam reg_addr_t RegRejected = 12'h074;
  localparam reg_addr_t RegSquashes = 12'h078;
  localparam reg_addr_t RegSteps = 12'h07C;

  // Run settings of stochastic sampling, written only while no run is active
  localparam reg_addr_t RegSampleCtrl = 12'h0A0;
  localparam reg_addr_t RegSampleSeedLo = 12'h0A4;
  localparam reg_addr_t RegSampleSeedHi = 12'h0A8;
  localparam reg_addr_t RegSampleInvTemp = 12'h0AC;

  // Tree shape, writable at any time
  localparam reg_addr_t RegTreeShape = 12'h0B0;

  // Per-context banks
  localparam reg_addr_t CtxBankBase0 = 12'h200;
  localparam reg_addr_t CtxBankBase1 = 12'h400;
  localparam int unsigned CtxBankBytes = 'h200;

  // Offsets inside a context bank
  localparam reg_addr_t CtxProgBaseLo = 12'h000;
  localparam reg_addr_t CtxProgBaseHi = 12'h004;
  localparam reg_addr_t CtxProgLen = 12'h008;
  localparam reg_addr_t CtxArm = 12'h00C;
  localparam reg_addr_t CtxLayerSize0 = 12'h010;
  localparam reg_addr_t CtxLayerSize1 = 12'h014;
  localparam reg_addr_t CtxLayerSize2 = 12'h018;
  localparam reg_addr_t CtxLayerSize3 = 12'h01C;
  localparam reg_addr_t CtxKvBaseLo = 12'h020;
  localparam reg_addr_t CtxKvBaseHi = 12'h024;
  localparam reg_addr_t CtxKvCapLog2 = 12'h028;
  localparam reg_addr_t CtxKvSeedLen = 12'h02C;
  localparam reg_addr_t CtxKvLen = 12'h030;
  localparam reg_addr_t CtxTbWinBase = 12'h034;
  localparam reg_addr_t CtxTbWinLimit = 12'h038;
  localparam reg_addr_t CtxBaseLo2 = 12'h040;  // BASEn_LO at 0x040 + 8 * (n - 2)
  localparam reg_addr_t CtxBaseHi2 = 12'h044;  // BASEn_HI at 0x044 + 8 * (n - 2)
  localparam reg_addr_t CtxWdogLimit = 12'h070;
  localparam reg_addr_t CtxRetryBudget = 12'h074;
  localparam reg_addr_t CtxFaultInfo = 12'h078;
  localparam reg_addr_t CtxFaultAddrLo = 12'h07C;
  localparam reg_addr_t CtxFaultAddrHi = 12'h080;
  localparam reg_addr_t CtxStatus = 12'h084;
  localparam reg_addr_t CtxSquashFaults = 12'h088;
  localparam reg_addr_t CtxRotN = 12'h090;
  localparam reg_addr_t CtxRotUpper = 12'h094;
  localparam reg_addr_t CtxRotLower = 12'h098;
  localparam reg_addr_t CtxHmatUpper = 12'h100;  // row r at 0x100 + 4 * r
  localparam reg_addr_t CtxHmatLower = 12'h180;  // row r at 0x180 + 4 * r

  localparam int unsigned NumBaseRegsFromHost = 6;  // BASE2 to BASE7
  localparam int unsigned HmatOrderMax = 32;

  // RUN_CTRL bits (write 1)
  localparam int unsigned RunCtrlStart = 0;
  localparam int unsigned RunCtrlStop = 1;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqFault0 = 1;
  localparam int unsigned IrqFault1 = 2;
  localparam int unsigned IrqParked0 = 3;
  localparam int unsigned IrqParked1 = 4;
  localparam int unsigned IrqToken = 5;
  localparam int unsigned IrqArmTaken0 = 6;
  localparam int unsigned IrqArmTaken1 = 7;
  localparam int unsigned NumIrqs = 8;

  // ARM register bits
  localparam int unsigned ArmPending = 0;
  localparam int unsigned ArmLoading = 1;
  localparam int unsigned ArmBankValid = 2;
  localparam int unsigned ArmActiveBank = 3;

  // SAMPLE_CTRL bits
  localparam int unsigned SampleCtrlEnable = 0;
  localparam logic [31:0] SampleInvTempReset = 32'h3F80_0000;

  // TREE_SHAPE: node count in bits 2:0, parent of node i in bits 4i+2:4i
  localparam logic [31:0] TreeShapeReset = 32'h0000_0001;

  // PERF_CTRL bits
  localparam int unsigned PerfClear = 0;
  localparam int unsigned PerfFreeze = 1;

  // CTX_STATUS fields: first bit of each
  localparam int unsigned CtxStatusState = 0;  // [2:0]
  localparam int unsigned CtxStatusEpoch = 8;  // [15:8]
  localparam int unsigned CtxStatusActiveBank = 16;
  localparam int unsigned CtxStatusBankValid = 17;
  localparam int unsigned CtxStatusDrained = 18;  // every counter zero, every queue empty
  localparam int unsigned CtxStatusQueueEmpty = 19;  // [22:19], bit 19 + q for queue q
  localparam logic [31:0] CtxStatusReset = 32'h007C_0000;

  typedef struct packed {
    logic [23:0] reserved;
    logic eos_enable;
    logic [2:0] depth;
    logic [1:0] reserved_mode;
    spec_mode_e mode;
  } run_cfg_reg_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic [7:0] blocks;
    logic [2:0] reserved_m;
    logic [4:0] m_minus_one;
    logic [4:0] reserved_k;
    logic [2:0] k;
  } rot_pass_reg_t;

  // Rotation pass as used by the datapath
  typedef struct packed {
    logic [2:0] k;
    logic [5:0] m;
    logic [7:0] blocks;
  } rot_pass_t;

  typedef struct packed {
    logic [14:0] n;
    rot_pass_t upper;
    rot_pass_t lower;
    logic [HmatOrderMax-1:0][HmatOrderMax-1:0] hmat_upper;
    logic [HmatOrderMax-1:0][HmatOrderMax-1:0] hmat_lower;
  } rot_cfg_t;

  // Active configuration of one context
  typedef struct packed {
    logic [NumLayerSizes-1:0][SizeW-1:0] layer_size;
    ext_addr_t kv_base;
    logic [3:0] kv_cap_log2;
    tb_addr_t tb_win_base;
    logic [TbAddrW:0] tb_win_limit;
    logic [NumBaseRegsFromHost-1:0][ExtAddrW-1:0] base;
    rot_cfg_t rot;
  } ctx_cfg_t;

  // Program load request for the idle bank
  typedef struct packed {
    ext_addr_t base;
    logic [ProgAddrW:0] length;
  } prog_load_t;

  // Stochastic sampling: enable, seed and 1/T as FP32
  typedef struct packed {
    logic enable;
    logic [63:0] seed;
    logic [31:0] inv_temp;
  } sample_cfg_t;

  // Run configuration
  typedef struct packed {
    spec_mode_e mode;
    logic [2:0] depth;
    logic [31:0] max_tokens;
    logic eos_enable;
    token_t eos_id;
    ext_addr_t hist_base;
    logic [4:0] hist_size_log2;
    logic [31:0] prompt_len;
    sample_cfg_t sample;
    tree_shape_t tree_shape;
  } run_cfg_t;

  // Per-context status reported to the register port. drained and queue_empty come from the
  // scheduler's register, one cycle older than state and epoch.
  typedef struct packed {
    ctx_state_e state;
    epoch_t epoch;
    logic [31:0] kv_len;
    logic drained;
    logic [NumQueues-1:0] queue_empty;
  } ctx_status_t;

  // Events counted by the performance counters
  typedef struct packed {
    logic mac_busy;
    logic [7:0] weights;
    logic cb_read;
    logic [3:0] accepted;
    logic [3:0] rejected;
    logic squash;
    logic step;
    logic restart_valid;
    logic [15:0] restart_cycles;
    logic [NumCtx-1:0][2:0] squash_faults;
  } perf_events_t;

endpackage
