// Shared types of Felting-NPU: instructions, queues, commands and unit interfaces
package fn_pkg;

  // Sizes
  localparam int unsigned NumCtx = 2;
  localparam int unsigned CtxW = 1;
  localparam int unsigned NumQueues = 4;
  localparam int unsigned EpochW = 8;
  localparam int unsigned ExtAddrW = 40;
  localparam int unsigned TokenW = 17;
  localparam int unsigned PosW = 32;
  localparam int unsigned TokenLanes = 8;
  localparam int unsigned WeightLanes = 128;
  localparam int unsigned SizeW = 18;
  localparam int unsigned InstrW = 128;
  localparam int unsigned OperandW = 114;
  localparam int unsigned OpcodeW = 6;
  localparam int unsigned NumBaseRegs = 16;
  localparam int unsigned BaseRegW = 4;
  localparam int unsigned NumLayerSizes = 4;
  localparam int unsigned LoopLevels = 2;
  localparam int unsigned LoopCountW = 16;
  localparam int unsigned ProgDepth = 1024;
  localparam int unsigned ProgAddrW = 10;
  localparam int unsigned CounterW = 4;
  localparam int unsigned MaxDraftDepth = 7;

  // Tree drafts
  localparam int unsigned MaxTreeNodes = 7;
  localparam int unsigned TreeMaxChildren = 4;
  localparam int unsigned LaneOffsetW = 3;

  // Scratchpad geometry (32-byte words)
  localparam int unsigned WordBytes = 32;
  localparam int unsigned WordW = 256;
  localparam int unsigned SpadAddrW = 16;
  localparam int unsigned TbAddrW = 15;
  localparam int unsigned TbWords = 32768;
  localparam int unsigned WbWords = 16384;
  localparam int unsigned WbHalfWords = 8192;
  localparam int unsigned KvbWords = 8192;
  localparam int unsigned KvbCtxWords = 4096;
  localparam int unsigned KvbSlotWords = 2048;
  localparam int unsigned TbBanks = 32;
  localparam int unsigned WbBanksPerHalf = 16;
  localparam int unsigned KvbBanksPerHalf = 8;
  localparam logic [SpadAddrW-1:0] SpadTbBase = 16'h0000;
  localparam logic [SpadAddrW-1:0] SpadWbBase = 16'h8000;
  localparam logic [SpadAddrW-1:0] SpadKvbBase = 16'hC000;
  localparam logic [SpadAddrW-1:0] SpadEnd = 16'hE000;

  // KV ring
  localparam int unsigned KvCapLog2Min = 6;
  localparam int unsigned KvCapLog2Max = 13;
  localparam int unsigned KvSpareSlots = 16;
  localparam int unsigned HeadDimMax = 128;

  // Ring pointers count words and wrap
  localparam int unsigned RingPtrW = 32;

  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [ExtAddrW-1:0] ext_addr_t;
  typedef logic [SpadAddrW-1:0] spad_addr_t;
  typedef logic [TbAddrW-1:0] tb_addr_t;
  typedef logic [TokenW-1:0] token_t;
  typedef logic [PosW-1:0] pos_t;
  typedef logic [SizeW-1:0] size_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [RingPtrW-1:0] ring_ptr_t;
  typedef logic [ProgAddrW-1:0] prog_addr_t;
  typedef logic [CounterW-1:0] counter_t;

  // Queues
  typedef enum logic [1:0] {
    QueueLd  = 2'd0,
    QueueDwl = 2'd1,
    QueueCmp = 2'd2,
    QueueSt  = 2'd3
  } queue_e;

  // Bit q of a mask names queue q
  typedef logic [NumQueues-1:0] queue_mask_t;

  // Opcodes
  typedef enum logic [OpcodeW-1:0] {
    // executed at fetch, never queued
    OpNop        = 6'h00,
    OpEnd        = 6'h01,
    OpLoop       = 6'h02,
    OpEndLoop    = 6'h03,
    OpBaseSet    = 6'h04,
    OpBaseAdd    = 6'h05,
    OpLayer      = 6'h06,
    // LD queue
    OpLoad2d     = 6'h10,
    OpGather     = 6'h11,
    OpWeightLoad = 6'h12,
    OpKvLoad     = 6'h13,
    // DWL queue
    OpDraftLoad  = 6'h18,
    OpNmsCopy    = 6'h19,
    // CMP queue
    OpMatmul     = 6'h20,
    OpVector     = 6'h21,
    OpRotate     = 6'h22,
    OpHandoff    = 6'h23,
    // ST queue
    OpStore2d    = 6'h30,
    OpKvAppend   = 6'h31
  } opcode_e;

  // Instruction word
  typedef struct packed {
    opcode_e opcode;
    queue_mask_t wait_mask;
    queue_mask_t signal_mask;
    logic [OperandW-1:0] operands;
  } instr_t;

  // Size operand: an immediate, or a value chosen at decode
  typedef enum logic [2:0] {
    SizeLayer0 = 3'd0,
    SizeLayer1 = 3'd1,
    SizeLayer2 = 3'd2,
    SizeLayer3 = 3'd3,
    SizeWindow = 3'd4,
    SizeTokens = 3'd5
  } size_src_e;

  typedef struct packed {
    logic indirect;
    logic [SizeW-1:0] value;
  } size_op_t;

  // Operand layouts, each OperandW bits

  typedef struct packed {
    logic [OperandW-19-1:0] reserved;
    logic level;
    logic [1:0] reserved_level;
    logic [LoopCountW-1:0] count;
  } loop_ops_t;

  typedef struct packed {
    logic [OperandW-4-ExtAddrW-1:0] reserved;
    logic [BaseRegW-1:0] dest;
    ext_addr_t value;
  } base_set_ops_t;

  typedef struct packed {
    logic [OperandW-8-ExtAddrW-1:0] reserved;
    logic [BaseRegW-1:0] dest;
    logic [BaseRegW-1:0] source;
    logic [ExtAddrW-1:0] increment;
  } base_add_ops_t;

  // Load2d, Store2d: ext <-> TB rectangle of whole words
  typedef struct packed {
    logic [BaseRegW-1:0] base;
    logic [31:0] offset;
    tb_addr_t tb_addr;
    logic [11:0] row_words;
    logic [11:0] rows;
    logic [23:0] ext_stride;
    tb_addr_t tb_stride;
  } move_ops_t;

  typedef enum logic {
    GatherByToken    = 1'b0,
    GatherByPosition = 1'b1
  } gather_index_e;

  typedef struct packed {
    logic [29:0] reserved;
    logic [BaseRegW-1:0] base;
    logic [31:0] offset;
    tb_addr_t tb_addr;
    logic [11:0] row_words;
    tb_addr_t tb_stride;
    gather_index_e index;
    logic [4:0] pitch_log2;
  } gather_ops_t;

  typedef struct packed {
    logic [OperandW-4-32-24-1:0] reserved;
    logic [BaseRegW-1:0] base;
    logic [31:0] offset;
    logic [23:0] words;
  } weight_load_ops_t;

  typedef enum logic {
    KvKeys   = 1'b0,
    KvValues = 1'b1
  } kv_kind_e;

  typedef struct packed {
    logic [OperandW-4-32-1-8-1:0] reserved;
    logic [BaseRegW-1:0] base;
    logic [31:0] offset;
    kv_kind_e kind;
    logic [7:0] head_dim;
  } kv_load_ops_t;

  typedef struct packed {
    logic [OperandW-4-32-1-8-TbAddrW-1:0] reserved;
    logic [BaseRegW-1:0] base;
    logic [31:0] offset;
    kv_kind_e kind;
    logic [7:0] head_dim;
    tb_addr_t tb_addr;
  } kv_append_ops_t;

  typedef struct packed {
    logic [OperandW-4-32-24-19-19-6-5-1:0] reserved;
    logic [BaseRegW-1:0] base;
    logic [31:0] index_offset;
    logic [23:0] codebook_offset;
    size_op_t k;
    size_op_t n;
    logic [5:0] block_lanes;
    logic [4:0] block_span_log2;
  } draft_load_ops_t;

  typedef struct packed {
    logic [OperandW-4-32-TbAddrW-16-1:0] reserved;
    logic [BaseRegW-1:0] base;
    logic [31:0] offset;
    tb_addr_t tb_addr;
    logic [15:0] words;
  } nms_copy_ops_t;

  typedef enum logic [1:0] {
    WeightFromWb     = 2'd0,
    WeightFromKvKeys = 2'd1,
    WeightFromKvVals = 2'd2,
    WeightFromDraft  = 2'd3
  } weight_src_e;

  typedef enum logic {
    WeightInt4 = 1'b0,
    WeightInt8 = 1'b1
  } weight_fmt_e;

  typedef enum logic {
    Group128  = 1'b0,
    GroupAllK = 1'b1
  } group_mode_e;

  typedef enum logic [1:0] {
    ScaleInStream  = 2'd0,
    ScaleTable     = 2'd1,
    ScaleImmediate = 2'd2
  } scale_mode_e;

  typedef enum logic [1:0] {
    OutToTb     = 2'd0,
    OutToArgmax = 2'd1
  } out_mode_e;

  typedef struct packed {
    logic [OperandW-3*TbAddrW-16-2*19-2-1-1-2-2-1:0] reserved;
    tb_addr_t act_addr;
    tb_addr_t act_scale_addr;
    tb_addr_t dest_addr;
    logic [15:0] scale;
    size_op_t k;
    size_op_t n;
    weight_src_e weight_src;
    weight_fmt_e weight_fmt;
    group_mode_e group_mode;
    scale_mode_e scale_mode;
    out_mode_e out_mode;
  } matmul_ops_t;

  typedef enum logic [4:0] {
    VecRmsNorm   = 5'd0,
    VecRope      = 5'd1,
    VecSwiglu    = 5'd2,
    VecSoftmax   = 5'd3,
    VecAdd       = 5'd4,
    VecQuantize  = 5'd5,
    VecRequant   = 5'd6,
    VecToFp16    = 5'd7,
    VecToFp32    = 5'd8,
    VecTranspose = 5'd9,
    VecCopy      = 5'd10,
    VecScale     = 5'd11
  } vec_func_e;

  typedef enum logic [1:0] {
    ElemInt8 = 2'd0,
    ElemFp16 = 2'd1,
    ElemFp32 = 2'd2
  } elem_type_e;

  typedef struct packed {
    logic [OperandW-5-3*TbAddrW-19-32-2-1:0] reserved;
    vec_func_e func;
    tb_addr_t src_a;
    tb_addr_t src_b;
    tb_addr_t dest;
    size_op_t length;
    logic [31:0] imm;
    elem_type_e elem;
  } vector_ops_t;

  typedef struct packed {
    logic [OperandW-3*TbAddrW-19-1:0] reserved;
    tb_addr_t src;
    tb_addr_t dest;
    tb_addr_t work;
    size_op_t length;
  } rotate_ops_t;

  typedef enum logic [1:0] {HandoffArgmax = 2'd0} handoff_kind_e;

  typedef struct packed {
    logic [OperandW-2-1:0] reserved;
    handoff_kind_e kind;
  } handoff_ops_t;

  // Command issued to an engine, with operands resolved at decode
  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    opcode_e opcode;
    logic [OperandW-1:0] operands;
    ext_addr_t ext_addr;
    size_t size_a;
    size_t size_b;
  } cmd_t;

  // Completion of a command, posted in program order per context and queue
  typedef struct packed {
    ctx_t   ctx;
    epoch_t epoch;
  } cpl_t;

  // Tree region of a step. Lane i is at position base + lane_offset[i], region slot base + j holds
  // position base + slot_offset[j], and lane i sees region slot j only where visible[i][j] is set.
  // A chain step has base = position, both offsets equal to the index and a lower-triangular matrix.
  typedef struct packed {
    pos_t base;
    logic [TokenLanes-1:0][LaneOffsetW-1:0] lane_offset;
    logic [TokenLanes-1:0][LaneOffsetW-1:0] slot_offset;
    logic [TokenLanes-1:0][TokenLanes-1:0] visible;
  } region_t;

  // Step parameters of a context, fixed for the whole step. position is the slot of lane 0's
  // append, and also its position in a chain step.
  typedef struct packed {
    logic [3:0] tokens;
    pos_t position;
    pos_t floor;
    logic [TokenLanes-1:0][TokenW-1:0] token_ids;
    region_t region;
  } step_t;

  // Tree shape: the node count and the parent of each node
  typedef struct packed {
    logic [MaxTreeNodes:1][2:0] parent;
    logic [2:0] nodes;
  } tree_shape_t;

  // Faults
  typedef enum logic [3:0] {
    FaultNone            = 4'd0,
    FaultIllegalOpcode   = 4'd1,
    FaultIllegalMask     = 4'd2,
    FaultIllegalOperand  = 4'd3,
    FaultTbWindow        = 4'd4,
    FaultLoopNesting     = 4'd5,
    FaultProgramEnd      = 4'd6,
    FaultCounterOverflow = 4'd7,
    FaultCounterAtEnd    = 4'd8,
    FaultWatchdog        = 4'd9,
    FaultAxiSlverr       = 4'd10,
    FaultAxiDecerr       = 4'd11,
    FaultHistoryWrite    = 4'd12,
    FaultHostAbort       = 4'd13
  } fault_cause_e;

  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    fault_cause_e cause;
    ext_addr_t addr;
  } fault_t;

  // Scratchpad lane request and response
  typedef struct packed {
    logic write;
    spad_addr_t addr;
    word_t wdata;
  } spad_req_t;

  typedef struct packed {word_t rdata;} spad_rsp_t;

  // Scratchpad lanes
  typedef enum int unsigned {
    LaneDmaWrite0  = 0,
    LaneDmaWrite1  = 1,
    LaneDmaRead    = 2,
    LaneDraftWrite0 = 3,
    LaneDraftWrite1 = 4,
    LaneTensorAct  = 5,
    LaneTensorW0   = 6,
    LaneTensorW1   = 7,
    LaneTensorW2   = 8,
    LaneTensorW3   = 9,
    LaneTensorOut  = 10,
    LaneVecRead0   = 11,
    LaneVecRead1   = 12,
    LaneVecRead2   = 13,
    LaneVecRead3   = 14,
    LaneVecWrite0  = 15,
    LaneVecWrite1  = 16,
    LaneRotRead0   = 17,
    LaneRotRead1   = 18,
    LaneRotWrite0  = 19,
    LaneRotWrite1  = 20
  } spad_lane_e;
  localparam int unsigned NumSpadLanes = 21;

  // Draft weight beat: 32 lookups of four INT4 weights
  localparam int unsigned DraftLookups = 32;
  typedef struct packed {
    logic [WeightLanes-1:0][3:0] weights;
    logic last;
  } draft_beat_t;

  // Argmax update from the tensor drain
  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    size_t channel;
    logic [TokenLanes-1:0][31:0] logits;
  } argmax_upd_t;

  // Speculation controller modes
  typedef enum logic [1:0] {
    ModeTargetOnly = 2'd0,
    ModeSequential = 2'd1,
    ModeParallel   = 2'd2,
    ModeTree       = 2'd3
  } spec_mode_e;

  // Context states seen by the host
  typedef enum logic [2:0] {
    CtxIdle      = 3'd0,
    CtxRunning   = 3'd1,
    CtxSquashing = 3'd2,
    CtxFaulted   = 3'd3,
    CtxParked    = 3'd4
  } ctx_state_e;

  // Launch of a step by the speculation controller
  typedef struct packed {
    ctx_t  ctx;
    step_t step;
  } launch_t;


  // CMP engines
  localparam int unsigned NumCmpEngines = 4;
  typedef enum logic [1:0] {
    EngineTensor = 2'd0,
    EngineVector = 2'd1,
    EngineRotate = 2'd2,
    EngineSpec   = 2'd3
  } cmp_engine_e;

  // Program fetch through the DMA, in 32-byte words of two instructions
  localparam int unsigned ProgWords = ProgDepth / 2;
  typedef struct packed {
    ctx_t ctx;
    ext_addr_t addr;
    logic [ProgAddrW-1:0] words;
  } prog_rd_req_t;

  typedef struct packed {
    ctx_t ctx;
    logic [ProgAddrW-2:0] index;
    word_t data;
    logic error;
  } prog_data_t;

  // Token-history access through the DMA: up to eight consecutive entries
  localparam int unsigned HistMaxEntries = 8;
  typedef struct packed {
    logic write;
    ext_addr_t addr;
    logic [3:0] count;
    logic [HistMaxEntries-1:0][31:0] data;
  } hist_req_t;

  // A failed read names its failed burst, the first part when both failed
  typedef struct packed {
    logic write;
    logic error;
    logic decerr;
    ext_addr_t error_addr;
    logic [HistMaxEntries-1:0][31:0] data;
  } hist_rsp_t;

  // Ring pointers exchanged between a stream producer and its matmul
  localparam int unsigned NumKvRings = NumCtx;

  // Region of a chain step at position p
  function automatic region_t chain_region(pos_t p);
    region_t region;
    region.base = p;
    for (int lane = 0; lane < TokenLanes; lane++) begin
      region.lane_offset[lane] = LaneOffsetW'(lane);
      region.slot_offset[lane] = LaneOffsetW'(lane);
      for (int slot = 0; slot < TokenLanes; slot++) begin
        region.visible[lane][slot] = (slot <= lane);
      end
    end
    return region;
  endfunction

  // Helpers
  function automatic queue_e opcode_queue(opcode_e op);
    case (op)
      OpLoad2d, OpGather, OpWeightLoad, OpKvLoad: return QueueLd;
      OpDraftLoad, OpNmsCopy: return QueueDwl;
      OpStore2d, OpKvAppend: return QueueSt;
      default: return QueueCmp;
    endcase
  endfunction

  function automatic logic opcode_is_control(opcode_e op);
    case (op)
      OpNop, OpEnd, OpLoop, OpEndLoop, OpBaseSet, OpBaseAdd, OpLayer: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

endpackage
