// Types local to the command scheduler
package fn_sched_pkg;

  import fn_pkg::*;

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned OutstandingDepth = 16;
  localparam int unsigned ProgWordAddrW = ProgAddrW - 1;
  localparam int unsigned ProgLenW = ProgAddrW + 1;
  localparam int unsigned NumTbRanges = 3;
  localparam int unsigned TbCountW = 28;
  localparam int unsigned TbRoomW = TbAddrW + 2;

  // Cycles from a taken launch to the first fetch, so that the register port
  // has made the armed set active before base registers and sizes are read
  localparam int unsigned PrologueCycles = 3;

  // Cycles an aborted context stays draining before engine busy is trusted
  localparam int unsigned DrainMinCycles = 2;

  // Rings that pair a stream with its matmul
  localparam int unsigned NumRings = 3;
  typedef enum logic [1:0] {
    RingWb    = 2'd0,
    RingKv    = 2'd1,
    RingDraft = 2'd2,
    RingNone  = 2'd3
  } ring_e;

  // Queue entry: a command without its context and epoch
  typedef struct packed {
    opcode_e opcode;
    logic [OperandW-1:0] operands;
    ext_addr_t ext_addr;
    size_t size_a;
    size_t size_b;
    queue_mask_t wait_mask;
    queue_mask_t signal_mask;
    prog_addr_t index;
    ring_e stream_ring;
    ring_e matmul_ring;
    cmp_engine_e engine;
  } entry_t;

  // Issued instruction awaiting its completion
  typedef struct packed {
    queue_mask_t signal_mask;
    prog_addr_t  index;
  } outstanding_t;

  // How the word count of a TB range follows from the resolved sizes. With K the resolved
  // size_a: CountQuarterA ceil(K / 4), CountHalfA ceil(K / 2), CountEighthA ceil(K / 8), and
  // CountTokensN the eight token rows of K elements of N bits (8 ceil(K N / 256)). CountRope
  // is the cosine and sine rows of ROPE with head_dim h in the range's words field:
  // h / 2 + ceil(min(K, h) / 2), which is h when K >= h and (K + h + 1) / 2 otherwise.
  typedef enum logic [3:0] {
    CountFixed       = 4'd0,
    CountQuarterA    = 4'd1,
    CountSizeB       = 4'd2,
    CountHalfA       = 4'd3,
    CountQuarterAOne = 4'd4,
    CountSizeA       = 4'd5,
    CountEighthA     = 4'd6,
    CountTokens8     = 4'd7,
    CountTokens16    = 4'd8,
    CountTokens32    = 4'd9,
    CountRope        = 4'd10
  } count_kind_e;

  typedef struct packed {
    logic enable;
    tb_addr_t start;
    count_kind_e kind;
    logic [SizeW:0] words;
  } tb_range_t;

  // Instruction leaving fetch for decode
  typedef struct packed {
    opcode_e opcode;
    queue_mask_t wait_mask;
    queue_mask_t signal_mask;
    logic [OperandW-1:0] operands;
    prog_addr_t index;
    logic enqueue;
    queue_e target_queue;
    logic base_write;
    logic [BaseRegW-1:0] base_dest;
    ext_addr_t base_value;
    ext_addr_t addend;
    size_op_t size_a;
    size_op_t size_b;
    logic [11:0] multiplier_a;
    tb_addr_t multiplier_b;
    tb_range_t [NumTbRanges-1:0] ranges;
    logic fault;
    fault_cause_e cause;
  } fetched_t;

  // Context phases
  typedef enum logic [2:0] {
    PhaseIdle     = 3'd0,
    PhasePrologue = 3'd1,
    PhaseRun      = 3'd2,
    PhaseFaulted  = 3'd3,
    PhaseDrain    = 3'd4
  } phase_e;

  function automatic ring_e stream_ring(opcode_e op);
    case (op)
      OpWeightLoad: return RingWb;
      OpKvLoad: return RingKv;
      OpDraftLoad: return RingDraft;
      default: return RingNone;
    endcase
  endfunction

  function automatic ring_e source_ring(weight_src_e source);
    case (source)
      WeightFromWb: return RingWb;
      WeightFromKvKeys, WeightFromKvVals: return RingKv;
      default: return RingDraft;
    endcase
  endfunction

  function automatic cmp_engine_e opcode_engine(opcode_e op);
    case (op)
      OpVector:  return EngineVector;
      OpRotate:  return EngineRotate;
      OpHandoff: return EngineSpec;
      default:   return EngineTensor;
    endcase
  endfunction

  function automatic logic opcode_known(opcode_e op);
    case (op)
      OpNop, OpEnd, OpLoop, OpEndLoop, OpBaseSet, OpBaseAdd, OpLayer, OpLoad2d, OpGather,
      OpWeightLoad, OpKvLoad, OpDraftLoad, OpNmsCopy, OpMatmul, OpVector, OpRotate, OpHandoff,
      OpStore2d, OpKvAppend:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

endpackage
