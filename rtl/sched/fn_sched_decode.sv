// Operand resolution and checks of one context (decode stages D2 and D3). D2 adds the base register
// to the offset, resolves the size operands, checks the operands and works out the TB words the
// instruction touches. D3 checks those words against the TB window and a ROTATE against the
// rotation settings, and then writes the command into its queue or reports the fault.

`include "fn_assert.svh"

module fn_sched_decode
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_sched_pkg::*;
#(
    parameter int unsigned CTX = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t cfg_i,
    input step_t    step_i,
    input logic     kill_i,

    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  fetched_t in_i,
    output logic     d2_empty_o,
    output logic     empty_o,
    output logic     kill_fetch_o,

    output logic                     base_write_o,
    output logic      [BaseRegW-1:0] base_write_index_o,
    output ext_addr_t                base_write_value_o,

    output logic                   enq_valid_o,
    input  logic   [NumQueues-1:0] enq_ready_i,
    output queue_e                 enq_queue_o,
    output entry_t                 enq_entry_o,

    output logic         fault_valid_o,
    output fault_cause_e fault_cause_o,
    output prog_addr_t   fault_index_o
);

  localparam int unsigned WindowW = PosW + 2;
  localparam int unsigned ProductW = 12 + TbAddrW;
  localparam int unsigned WindowSpare = KvSpareSlots + 1;

  // Window length, recomputed every cycle from the step and the active set. The step and
  // the capacity are registered first because both arrive late from other units.
  logic signed [WindowW-1:0] position_q, tokens_q, floor_q, spare_q;
  logic signed [WindowW-1:0] base_q, lowest_q;
  logic [TokenLanes-1:0][LaneOffsetW-1:0] lane_offset_q;
  logic [LaneOffsetW-1:0] min_offset, min_offset_q;
  logic signed [WindowW-1:0] window_end_q, window_lower_q, window_floor_q;
  logic signed [WindowW-1:0] length_lower_q, length_floor_q;
  logic lower_wins_q;
  logic signed [WindowW-1:0] window_length;
  size_t window_q;

  assign window_length = lower_wins_q ? length_lower_q : length_floor_q;

  // Lowest lane offset of the step's lanes
  always_comb begin
    min_offset = '1;
    for (int lane = 0; lane < TokenLanes; lane++) begin
      if (4'(lane) < tokens_q[3:0] && lane_offset_q[lane] < min_offset) begin
        min_offset = lane_offset_q[lane];
      end
    end
    if (tokens_q == '0) begin
      min_offset = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      tokens_q <= '0;
      floor_q <= '0;
      spare_q <= '0;
      base_q <= '0;
      lane_offset_q <= '0;
      min_offset_q <= '0;
      lowest_q <= '0;
      window_end_q <= '0;
      window_lower_q <= '0;
      window_floor_q <= '0;
      length_lower_q <= '0;
      length_floor_q <= '0;
      lower_wins_q <= 1'b0;
      window_q <= '0;
    end else begin
      // Stage 0: step fields and C - 17
      position_q <= WindowW'(step_i.position);
      tokens_q <= WindowW'(step_i.tokens);
      floor_q <= WindowW'(step_i.floor);
      spare_q <= (WindowW'(1) << cfg_i.kv_cap_log2) - WindowW'(WindowSpare);
      base_q <= WindowW'(step_i.region.base);
      lane_offset_q <= step_i.region.lane_offset;

      // Lowest lane position, in two stages of its own. The step is set two cycles before the
      // capacity becomes active, so lowest_q is ready with spare_q and the prologue is unchanged.
      min_offset_q <= min_offset;
      lowest_q <= base_q + WindowW'(min_offset_q);

      // Stage 1: P + n and p_min - W + 1 = p_min - (C - 17)
      window_end_q <= position_q + tokens_q;
      window_lower_q <= lowest_q - spare_q;
      window_floor_q <= floor_q;

      // Stage 2: length from either start, and which start is later
      length_lower_q <= window_end_q - window_lower_q;
      length_floor_q <= window_end_q - window_floor_q;
      lower_wins_q <= window_lower_q > window_floor_q;

      // Stage 3: length, clamped at zero and at the largest size
      if (window_length < 0) begin
        window_q <= '0;
      end else if (window_length > WindowW'(2 ** SizeW - 1)) begin
        window_q <= '1;
      end else begin
        window_q <= SizeW'(window_length);
      end
    end
  end

  // Rotation settings, checked from the active set alone in three stages. The passes are
  // blocks x m x 2^k channels, at most 255 x 32 x 128.
  localparam int unsigned RotNW = 15;
  localparam int unsigned RotProductW = 14;
  localparam int unsigned RotSizeW = RotProductW + 7;
  localparam int unsigned RotMaxN = 16384;

  logic [RotNW-1:0] rot_n_q, rot_n1_q, rot_length_q;
  logic [RotProductW-1:0] upper_product_q, lower_product_q;
  logic [2:0] upper_k_q, lower_k_q;
  logic [RotSizeW-1:0] upper_size_q, lower_size_q;
  logic rot_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_n_q <= '0;
      rot_n1_q <= '0;
      rot_length_q <= '0;
      upper_product_q <= '0;
      lower_product_q <= '0;
      upper_k_q <= '0;
      lower_k_q <= '0;
      upper_size_q <= '0;
      lower_size_q <= '0;
      rot_ok_q <= 1'b0;
    end else begin
      // Stage 0: n and blocks x m
      rot_n_q <= (cfg_i.rot.n == '0) ? RotNW'(RotMaxN) : cfg_i.rot.n;
      upper_product_q <= RotProductW'(cfg_i.rot.upper.blocks) * RotProductW'(cfg_i.rot.upper.m);
      lower_product_q <= RotProductW'(cfg_i.rot.lower.blocks) * RotProductW'(cfg_i.rot.lower.m);
      upper_k_q <= cfg_i.rot.upper.k;
      lower_k_q <= cfg_i.rot.lower.k;

      // Stage 1: pass sizes
      upper_size_q <= RotSizeW'(upper_product_q) << upper_k_q;
      lower_size_q <= RotSizeW'(lower_product_q) << lower_k_q;
      rot_n1_q <= rot_n_q;

      // Stage 2: n a multiple of 64, passes within n and covering it
      rot_ok_q <= rot_n1_q[5:0] == '0 && rot_n1_q <= RotNW'(RotMaxN) &&
          upper_size_q <= RotSizeW'(rot_n1_q) && lower_size_q <= RotSizeW'(rot_n1_q) &&
          (RotSizeW + 1)'(upper_size_q) + (RotSizeW + 1)'(lower_size_q) >= (RotSizeW + 1)'(rot_n1_q);
      rot_length_q <= rot_n1_q;
    end
  end

  // D2 and D3 registers
  typedef struct packed {
    logic enable;
    logic start_ok;
    logic signed [TbRoomW-1:0] room;
    logic [SizeW:0] words;
  } range_check_t;

  typedef struct packed {
    entry_t entry;
    logic rotate;
    queue_e target_queue;
    logic enqueue;
    logic fault;
    fault_cause_e cause;
    range_check_t [NumTbRanges-1:0] ranges;
    logic [ProductW-1:0] product;
  } checked_t;

  logic d2_valid_q, d3_valid_q;
  fetched_t d2_q;
  checked_t d3_q, d3_d;
  logic d2_advance, d3_leave, d3_stall;

  // D2 views
  opcode_e opcode;
  move_ops_t move_ops;
  gather_ops_t gather_ops;
  weight_load_ops_t weight_load_ops;
  kv_load_ops_t kv_load_ops;
  kv_append_ops_t kv_append_ops;
  draft_load_ops_t draft_load_ops;
  nms_copy_ops_t nms_copy_ops;
  matmul_ops_t matmul_ops;
  vector_ops_t vector_ops;
  rotate_ops_t rotate_ops;
  handoff_ops_t handoff_ops;

  assign opcode = d2_q.opcode;
  assign move_ops = move_ops_t'(d2_q.operands);
  assign gather_ops = gather_ops_t'(d2_q.operands);
  assign weight_load_ops = weight_load_ops_t'(d2_q.operands);
  assign kv_load_ops = kv_load_ops_t'(d2_q.operands);
  assign kv_append_ops = kv_append_ops_t'(d2_q.operands);
  assign draft_load_ops = draft_load_ops_t'(d2_q.operands);
  assign nms_copy_ops = nms_copy_ops_t'(d2_q.operands);
  assign matmul_ops = matmul_ops_t'(d2_q.operands);
  assign vector_ops = vector_ops_t'(d2_q.operands);
  assign rotate_ops = rotate_ops_t'(d2_q.operands);
  assign handoff_ops = handoff_ops_t'(d2_q.operands);

  // Address and sizes
  ext_addr_t address;
  size_t size_a, size_b;
  logic size_a_bad, size_b_bad;

  assign address = d2_q.base_value + d2_q.addend;

  function automatic size_t resolve(size_op_t operand, ctx_cfg_t cfg, size_t window,
                                    logic [3:0] tokens);
    if (!operand.indirect) begin
      return operand.value;
    end
    case (operand.value[2:0])
      SizeLayer0: return cfg.layer_size[0];
      SizeLayer1: return cfg.layer_size[1];
      SizeLayer2: return cfg.layer_size[2];
      SizeLayer3: return cfg.layer_size[3];
      SizeWindow: return window;
      SizeTokens: return SizeW'(tokens);
      default: return '0;
    endcase
  endfunction

  function automatic logic size_reserved(size_op_t operand);
    return operand.indirect && (operand.value[SizeW-1:3] != '0 || operand.value[2:0] > SizeTokens);
  endfunction

  assign size_a = resolve(d2_q.size_a, cfg_i, window_q, step_i.tokens);
  assign size_b = resolve(d2_q.size_b, cfg_i, window_q, step_i.tokens);
  assign size_a_bad = size_reserved(d2_q.size_a) || size_a == '0;
  assign size_b_bad = size_reserved(d2_q.size_b) || size_b == '0;

  // Operand checks
  logic aligned32, aligned64, lanes_ok, bad_operand;

  assign aligned32 = address[4:0] == '0;
  assign aligned64 = address[5:0] == '0;
  assign lanes_ok = draft_load_ops.block_lanes != '0 &&
      (draft_load_ops.block_lanes & (draft_load_ops.block_lanes - 1'b1)) == '0 &&
      draft_load_ops.block_lanes <= 6'd32;

  always_comb begin
    bad_operand = 1'b0;
    case (opcode)
      OpLoad2d, OpStore2d: bad_operand = !aligned32 || move_ops.ext_stride[4:0] != '0;
      OpGather:
      bad_operand = gather_ops.reserved != '0 || gather_ops.pitch_log2 < 5'd5 || !aligned32;
      OpWeightLoad: bad_operand = weight_load_ops.reserved != '0 || CTX != 0 || !aligned32;
      OpKvLoad:
      bad_operand = kv_load_ops.reserved != '0 || !aligned32 ||
          !(kv_load_ops.head_dim == 8'd64 || kv_load_ops.head_dim == 8'd128);
      OpKvAppend:
      bad_operand = kv_append_ops.reserved != '0 || !aligned32 ||
          !(kv_append_ops.head_dim == 8'd64 || kv_append_ops.head_dim == 8'd128);
      OpDraftLoad:
      bad_operand = draft_load_ops.reserved != '0 || CTX != 1 || !aligned64 ||
          draft_load_ops.codebook_offset[5:0] != '0 || !lanes_ok || size_a_bad || size_b_bad;
      OpNmsCopy:
      bad_operand = nms_copy_ops.reserved != '0 || !aligned64 || nms_copy_ops.words == '0;
      OpMatmul:
      bad_operand = matmul_ops.reserved != '0 || matmul_ops.scale_mode == 2'd3 ||
          matmul_ops.out_mode > OutToArgmax || size_a_bad || size_b_bad ||
          (matmul_ops.weight_src == WeightFromWb && CTX != 0) ||
          (matmul_ops.weight_src == WeightFromDraft && CTX != 1);
      OpVector:
      bad_operand = vector_ops.reserved != '0 || vector_ops.func > VecScale ||
          vector_ops.elem == 2'd3 || size_a_bad;
      OpRotate: bad_operand = rotate_ops.reserved != '0 || size_a_bad;
      OpHandoff: bad_operand = handoff_ops.reserved != '0 || handoff_ops.kind != HandoffArgmax;
      default: ;
    endcase
  end

  // TB ranges. Every count is formed from the resolved size side by side and picked by the
  // range's kind, so the counts of VECTOR rows add no stage and D3 compares as before.
  logic [SizeW+1:0] quarter_a;
  logic [SizeW:0] half_a, eighth_a, tokens8_a, tokens16_a, tokens32_a;
  logic [SizeW:0] rope_head, rope_short, rope_words;
  logic [ProductW-1:0] product;

  assign quarter_a = ((SizeW + 2)'(size_a) + (SizeW + 2)'(3)) >> 2;
  assign half_a = (SizeW + 1)'(((SizeW + 2)'(size_a) + (SizeW + 2)'(1)) >> 1);
  assign eighth_a = (SizeW + 1)'(((SizeW + 2)'(size_a) + (SizeW + 2)'(7)) >> 3);
  assign tokens32_a = eighth_a << 3;
  assign tokens16_a = (SizeW + 1)'(((SizeW + 2)'(size_a) + (SizeW + 2)'(15)) >> 4) << 3;
  assign tokens8_a = (SizeW + 1)'(((SizeW + 2)'(size_a) + (SizeW + 2)'(31)) >> 5) << 3;

  // ROPE reads cosine rows from src_b and sine rows from src_b + h / 2, each for the
  // frequencies of min(K, h) channels, with h (head_dim) from imm[8:0]
  assign rope_head = d2_q.ranges[1].words;
  assign rope_short = (SizeW + 1)'(((SizeW + 2)'(size_a) + (SizeW + 2)'(rope_head) +
                                    (SizeW + 2)'(1)) >> 1);
  assign rope_words = ((SizeW + 1)'(size_a) >= rope_head) ? rope_head : rope_short;

  assign product = ProductW'(d2_q.multiplier_a) * ProductW'(d2_q.multiplier_b);

  // Command fields and the checked record
  always_comb begin
    d3_d = '0;
    d3_d.entry.opcode = opcode;
    d3_d.entry.operands = d2_q.operands;
    d3_d.entry.ext_addr = address;
    d3_d.entry.wait_mask = d2_q.wait_mask;
    d3_d.entry.signal_mask = d2_q.signal_mask;
    d3_d.entry.index = d2_q.index;
    d3_d.entry.stream_ring = stream_ring(opcode);
    d3_d.entry.matmul_ring = opcode == OpMatmul ? source_ring(matmul_ops.weight_src) : RingNone;
    d3_d.entry.engine = opcode_engine(opcode);
    d3_d.rotate = opcode == OpRotate;
    case (opcode)
      OpMatmul, OpDraftLoad: begin
        d3_d.entry.size_a = size_a;
        d3_d.entry.size_b = size_b;
      end
      OpVector, OpRotate: d3_d.entry.size_a = size_a;
      OpKvLoad: d3_d.entry.size_a = window_q;
      OpGather, OpKvAppend: d3_d.entry.size_a = SizeW'(step_i.tokens);
      default: ;
    endcase

    d3_d.target_queue = d2_q.target_queue;
    d3_d.enqueue = d2_q.enqueue;
    d3_d.fault = d2_q.fault || bad_operand;
    d3_d.cause = d2_q.fault ? d2_q.cause : FaultIllegalOperand;
    d3_d.product = product;

    for (int r = 0; r < NumTbRanges; r++) begin
      d3_d.ranges[r].enable = d2_q.ranges[r].enable;
      d3_d.ranges[r].start_ok = d2_q.ranges[r].start >= cfg_i.tb_win_base &&
          (TbAddrW + 1)'(d2_q.ranges[r].start) < cfg_i.tb_win_limit;
      d3_d.ranges[r].room = TbRoomW'(cfg_i.tb_win_limit) - TbRoomW'(d2_q.ranges[r].start);
      case (d2_q.ranges[r].kind)
        CountQuarterA: d3_d.ranges[r].words = (SizeW + 1)'(quarter_a);
        CountSizeB: d3_d.ranges[r].words = (SizeW + 1)'(size_b);
        CountHalfA: d3_d.ranges[r].words = (SizeW + 1)'(half_a);
        CountQuarterAOne: d3_d.ranges[r].words = (SizeW + 1)'(quarter_a + 1'b1);
        CountSizeA: d3_d.ranges[r].words = (SizeW + 1)'(size_a);
        CountEighthA: d3_d.ranges[r].words = eighth_a;
        CountTokens8: d3_d.ranges[r].words = tokens8_a;
        CountTokens16: d3_d.ranges[r].words = tokens16_a;
        CountTokens32: d3_d.ranges[r].words = tokens32_a;
        CountRope: d3_d.ranges[r].words = rope_words;
        default: d3_d.ranges[r].words = d2_q.ranges[r].words;
      endcase
    end
  end

  // D3 window and rotation checks
  logic [NumTbRanges-1:0] range_bad;
  logic window_fault, rotate_bad, d3_fault;

  always_comb begin
    for (int r = 0; r < NumTbRanges; r++) begin
      logic [TbCountW-1:0] total;
      total = TbCountW'(d3_q.ranges[r].words) + ((r == 0) ? TbCountW'(d3_q.product) : '0);
      range_bad[r] = d3_q.ranges[r].enable && total != '0 &&
          (!d3_q.ranges[r].start_ok || total > TbCountW'(d3_q.ranges[r].room));
    end
  end

  assign window_fault = range_bad != '0;
  assign rotate_bad = d3_q.rotate && (!rot_ok_q || d3_q.entry.size_a != SizeW'(rot_length_q));
  assign d3_fault = d3_q.fault || rotate_bad || window_fault;

  assign enq_valid_o = d3_valid_q && d3_q.enqueue && !d3_fault;
  assign enq_queue_o = d3_q.target_queue;
  assign enq_entry_o = d3_q.entry;
  assign d3_stall = enq_valid_o && !enq_ready_i[d3_q.target_queue];
  assign d3_leave = d3_valid_q && !d3_stall;

  assign fault_valid_o = d3_valid_q && d3_fault;
  assign fault_cause_o = d3_q.fault ? d3_q.cause : rotate_bad ? FaultIllegalOperand : FaultTbWindow;
  assign fault_index_o = d3_q.entry.index;

  // D2 moves on when D3 is free
  assign d2_advance = d2_valid_q && (!d3_valid_q || d3_leave);
  assign in_ready_o = (!d2_valid_q || d2_advance) && !kill_fetch_o;
  assign d2_empty_o = !d2_valid_q;
  assign empty_o = !d2_valid_q && !d3_valid_q;

  assign base_write_o = d2_advance && d2_q.base_write && !d2_q.fault && d2_q.base_dest != '0 &&
      !fault_valid_o;
  assign base_write_index_o = d2_q.base_dest;
  assign base_write_value_o = address;

  // A fault stops the younger instructions once it reaches D3, or in D2 when fetch found it. The
  // operand checks stay off this path because they run from the active set through the size
  // resolution, and a younger instruction that follows into D2 is dropped with the fault.
  assign kill_fetch_o = (d2_valid_q && d2_q.fault) || fault_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_valid_q <= 1'b0;
      d3_valid_q <= 1'b0;
    end else if (kill_i || fault_valid_o) begin
      d2_valid_q <= 1'b0;
      d3_valid_q <= 1'b0;
    end else begin
      if (in_ready_o) begin
        d2_valid_q <= in_valid_i;
      end
      if (!d3_valid_q || d3_leave) begin
        d3_valid_q <= d2_advance;
      end
    end
  end

  // Stage payloads are guarded by their valid bits
  always_ff @(posedge clk_i) begin
    if (in_ready_o) begin
      d2_q <= in_i;
    end
    if (!d3_valid_q || d3_leave) begin
      d3_q <= d3_d;
    end
  end

  // Checks
  `FN_ASSERT(d3_fault_not_queued_a, fault_valid_o |-> !enq_valid_o)
  `FN_ASSERT(rope_range_only_b_a,
             d2_valid_q |-> d2_q.ranges[0].kind != CountRope && d2_q.ranges[2].kind != CountRope)
  `FN_ASSERT(window_stable_a, d2_valid_q |-> $stable(cfg_i.kv_cap_log2))
  `FN_ASSERT(rotation_stable_a, (d2_valid_q || d3_valid_q) |-> $stable(cfg_i.rot.n) && $stable
                                (cfg_i.rot.upper) && $stable(cfg_i.rot.lower))
  `FN_ASSERT_KNOWN(enq_valid_known_a, enq_valid_o)
  `FN_ASSERT(enq_held_a, enq_valid_o && !enq_ready_i[enq_queue_o] && !kill_i |=> enq_valid_o)

endmodule
