// Fetch of one context: program counter, loops, base registers and the first decode stage. The bank
// RAM is read one instruction per cycle (F0 address, F1 data), and D1 executes the control
// instructions, checks opcode, masks and loop nesting, and picks out the operand fields. A taken
// ENDLOOP costs two bubbles, because the two instructions behind it were read on the fall-through.

`include "fn_assert.svh"

module fn_sched_fetch
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     start_i,
    input logic     base_load_i,
    input ctx_cfg_t cfg_i,
    input step_t    step_i,
    input logic     kill_i,

    input  logic  [     ProgLenW-1:0] program_length_i,
    output logic                      fetch_request_o,
    output logic  [ProgWordAddrW-1:0] fetch_address_o,
    input  word_t                     fetch_data_i,

    output logic     out_valid_o,
    input  logic     out_ready_i,
    output fetched_t out_o,
    input  logic     d2_empty_i,

    input logic                     base_write_i,
    input logic      [BaseRegW-1:0] base_write_index_i,
    input ext_addr_t                base_write_value_i,

    output logic       end_reached_o,
    output prog_addr_t end_index_o,
    output logic       layer_marker_o,
    output logic       busy_o
);

  // Program counter and stages
  logic fetching_d, fetching_q;
  logic [ProgLenW-1:0] pc_d, pc_q;
  logic f1_valid_d, f1_valid_q;
  logic [ProgLenW-1:0] f1_index_d, f1_index_q;
  logic d1_valid_d, d1_valid_q;
  instr_t instr_d, instr_q;
  logic [ProgLenW-1:0] d1_index_d, d1_index_q;

  // Loops
  logic [LoopLevels-1:0] loop_active_d, loop_active_q;
  logic [LoopLevels-1:0][ProgLenW-1:0] loop_start_d, loop_start_q;
  logic [LoopLevels-1:0][LoopCountW-1:0] loop_remaining_d, loop_remaining_q;

  // Base registers, br0 stays zero
  ext_addr_t [NumBaseRegs-1:0] base_d, base_q;

  logic layer_sent_d, layer_sent_q;
  logic layer_marker_d, layer_marker_q;
  logic end_reached_d, end_reached_q;
  prog_addr_t end_index_d, end_index_q;

  // Operand views
  opcode_e opcode;
  loop_ops_t loop_ops;
  base_set_ops_t base_set_ops;
  base_add_ops_t base_add_ops;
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

  assign opcode = instr_q.opcode;
  assign loop_ops = loop_ops_t'(instr_q.operands);
  assign base_set_ops = base_set_ops_t'(instr_q.operands);
  assign base_add_ops = base_add_ops_t'(instr_q.operands);
  assign move_ops = move_ops_t'(instr_q.operands);
  assign gather_ops = gather_ops_t'(instr_q.operands);
  assign weight_load_ops = weight_load_ops_t'(instr_q.operands);
  assign kv_load_ops = kv_load_ops_t'(instr_q.operands);
  assign kv_append_ops = kv_append_ops_t'(instr_q.operands);
  assign draft_load_ops = draft_load_ops_t'(instr_q.operands);
  assign nms_copy_ops = nms_copy_ops_t'(instr_q.operands);
  assign matmul_ops = matmul_ops_t'(instr_q.operands);
  assign vector_ops = vector_ops_t'(instr_q.operands);
  assign rotate_ops = rotate_ops_t'(instr_q.operands);

  // D1 checks
  logic   is_control;
  queue_e instr_queue;
  logic past_end, bad_opcode, bad_mask, bad_reserved, bad_loop;
  logic fault;
  fault_cause_e cause;

  assign is_control = opcode_is_control(opcode);
  assign instr_queue = opcode_queue(opcode);
  assign past_end = d1_index_q >= program_length_i;
  assign bad_opcode = !opcode_known(opcode);
  assign bad_mask = is_control ? (instr_q.wait_mask != '0 || instr_q.signal_mask != '0) :
      (instr_q.wait_mask[instr_queue] || instr_q.signal_mask[instr_queue]);

  always_comb begin
    bad_reserved = 1'b0;
    bad_loop = 1'b0;
    case (opcode)
      OpNop, OpEnd, OpLayer: bad_reserved = instr_q.operands != '0;
      OpBaseSet: bad_reserved = base_set_ops.reserved != '0;
      OpBaseAdd: bad_reserved = base_add_ops.reserved != '0;
      OpLoop: begin
        bad_reserved = loop_ops.reserved != '0;
        bad_loop = loop_ops.reserved_level != '0 || loop_ops.count == '0 ||
            (loop_ops.level ? !loop_active_q[0] || loop_active_q[1] : loop_active_q != '0);
      end
      OpEndLoop: begin
        bad_reserved = loop_ops.reserved != '0;
        bad_loop = loop_ops.reserved_level != '0 ||
            (loop_ops.level ? !loop_active_q[1] : !loop_active_q[0] || loop_active_q[1]);
      end
      default: ;
    endcase
  end

  always_comb begin
    fault = 1'b1;
    if (past_end) begin
      cause = FaultProgramEnd;
    end else if (bad_opcode) begin
      cause = FaultIllegalOpcode;
    end else if (bad_mask) begin
      cause = FaultIllegalMask;
    end else if (bad_reserved) begin
      cause = FaultIllegalOperand;
    end else if (bad_loop) begin
      cause = FaultLoopNesting;
    end else begin
      fault = 1'b0;
      cause = FaultNone;
    end
  end

  // D1 handshake
  logic layer_stall, d1_fire, d1_free, f1_free;
  logic passes, loop_taken, redirect, stop, read_now;

  assign layer_stall = d1_valid_q && opcode == OpLayer && !fault && !layer_sent_q;
  assign d1_fire = d1_valid_q && out_ready_i && !layer_stall;
  assign d1_free = !d1_valid_q || d1_fire;
  assign f1_free = !f1_valid_q || d1_free;
  assign passes = fault || !is_control || opcode == OpBaseSet || opcode == OpBaseAdd;
  assign loop_taken = opcode == OpEndLoop && loop_remaining_q[loop_ops.level] > LoopCountW'(1);
  assign redirect = d1_fire && !fault && loop_taken;
  assign stop = d1_fire && (fault || opcode == OpEnd);
  assign read_now = fetching_q && f1_free && !redirect && !stop && !kill_i;

  assign out_valid_o = d1_valid_q && !layer_stall && passes;
  assign fetch_request_o = read_now;
  assign fetch_address_o = pc_q[ProgAddrW-1:1];

  // Stage registers and loops
  always_comb begin
    fetching_d = fetching_q;
    pc_d = pc_q;
    f1_valid_d = f1_valid_q;
    f1_index_d = f1_index_q;
    d1_valid_d = d1_valid_q;
    instr_d = instr_q;
    d1_index_d = d1_index_q;
    loop_active_d = loop_active_q;
    loop_start_d = loop_start_q;
    loop_remaining_d = loop_remaining_q;
    layer_sent_d = layer_sent_q;
    layer_marker_d = 1'b0;
    end_reached_d = end_reached_q;
    end_index_d = end_index_q;

    if (read_now) begin
      pc_d = pc_q + 1'b1;
    end
    if (f1_free) begin
      f1_valid_d = read_now;
      f1_index_d = pc_q;
    end
    if (d1_free) begin
      d1_valid_d = f1_valid_q && !redirect && !stop;
      instr_d = f1_index_q[0] ? fetch_data_i[WordW-1:InstrW] : fetch_data_i[InstrW-1:0];
      d1_index_d = f1_index_q;
    end

    if (layer_stall && d2_empty_i) begin
      layer_sent_d   = 1'b1;
      layer_marker_d = 1'b1;
    end

    if (d1_fire && !fault) begin
      case (opcode)
        OpEnd: begin
          end_reached_d = 1'b1;
          end_index_d   = d1_index_q[ProgAddrW-1:0];
        end
        OpLayer: layer_sent_d = 1'b0;
        OpLoop: begin
          loop_active_d[loop_ops.level] = 1'b1;
          loop_start_d[loop_ops.level] = d1_index_q + 1'b1;
          loop_remaining_d[loop_ops.level] = loop_ops.count;
        end
        OpEndLoop: begin
          if (loop_taken) begin
            loop_remaining_d[loop_ops.level] = loop_remaining_q[loop_ops.level] - 1'b1;
            pc_d = loop_start_q[loop_ops.level];
          end else begin
            loop_active_d[loop_ops.level] = 1'b0;
          end
        end
        default: ;
      endcase
    end
    if (stop) begin
      fetching_d = 1'b0;
    end
    if (redirect || stop) begin
      f1_valid_d = 1'b0;
    end

    // A new step restarts from index zero with no loop open
    if (start_i) begin
      fetching_d = 1'b1;
      pc_d = '0;
      loop_active_d = '0;
      end_reached_d = 1'b0;
    end

    if (kill_i) begin
      fetching_d = 1'b0;
      f1_valid_d = 1'b0;
      d1_valid_d = 1'b0;
      layer_sent_d = 1'b0;
      layer_marker_d = 1'b0;
      loop_active_d = '0;
      end_reached_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetching_q <= 1'b0;
      pc_q <= '0;
      f1_valid_q <= 1'b0;
      f1_index_q <= '0;
      d1_valid_q <= 1'b0;
      d1_index_q <= '0;
      loop_active_q <= '0;
      loop_start_q <= '0;
      loop_remaining_q <= '0;
      layer_sent_q <= 1'b0;
      layer_marker_q <= 1'b0;
      end_reached_q <= 1'b0;
      end_index_q <= '0;
    end else begin
      fetching_q <= fetching_d;
      pc_q <= pc_d;
      f1_valid_q <= f1_valid_d;
      f1_index_q <= f1_index_d;
      d1_valid_q <= d1_valid_d;
      d1_index_q <= d1_index_d;
      loop_active_q <= loop_active_d;
      loop_start_q <= loop_start_d;
      loop_remaining_q <= loop_remaining_d;
      layer_sent_q <= layer_sent_d;
      layer_marker_q <= layer_marker_d;
      end_reached_q <= end_reached_d;
      end_index_q <= end_index_d;
    end
  end

  // The instruction word is data and needs no reset, its valid bit guards it
  always_ff @(posedge clk_i) begin
    instr_q <= instr_d;
  end

  assign end_reached_o = end_reached_q;
  assign end_index_o = end_index_q;
  assign layer_marker_o = layer_marker_q;
  assign busy_o = fetching_q || f1_valid_q || d1_valid_q;

  // Base registers
  always_comb begin
    base_d = base_q;
    if (base_write_i && base_write_index_i != '0) begin
      base_d[base_write_index_i] = base_write_value_i;
    end
    base_d[0] = '0;
    if (base_load_i) begin
      base_d[1] = cfg_i.kv_base;
      for (int n = 2; n < 2 + NumBaseRegsFromHost; n++) begin
        base_d[n] = cfg_i.base[n-2];
      end
      for (int n = 2 + NumBaseRegsFromHost; n < NumBaseRegs; n++) begin
        base_d[n] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else begin
      base_q <= base_d;
    end
  end

  // Base register read with bypass from the write in D2
  logic [BaseRegW-1:0] base_index;
  ext_addr_t base_value;

  always_comb begin
    case (opcode)
      OpLoad2d, OpStore2d: base_index = move_ops.base;
      OpGather: base_index = gather_ops.base;
      OpWeightLoad: base_index = weight_load_ops.base;
      OpKvLoad: base_index = kv_load_ops.base;
      OpKvAppend: base_index = kv_append_ops.base;
      OpDraftLoad: base_index = draft_load_ops.base;
      OpNmsCopy: base_index = nms_copy_ops.base;
      OpBaseAdd: base_index = base_add_ops.source;
      default: base_index = '0;
    endcase
  end

  always_comb begin
    if (base_write_i && base_write_index_i == base_index && base_index != '0) begin
      base_value = base_write_value_i;
    end else begin
      base_value = base_q[base_index];
    end
  end

  // Operand fields for D2
  logic [3:0] tokens_less_one;
  assign tokens_less_one = step_i.tokens - 1'b1;

  // Channel rows and token rows of a TRANSPOSE or COPY element type
  count_kind_e vector_channel_kind, vector_token_kind;
  always_comb begin
    case (vector_ops.elem)
      ElemInt8: begin
        vector_channel_kind = CountQuarterA;
        vector_token_kind   = CountTokens8;
      end
      ElemFp16: begin
        vector_channel_kind = CountHalfA;
        vector_token_kind   = CountTokens16;
      end
      default: begin
        vector_channel_kind = CountSizeA;
        vector_token_kind   = CountTokens32;
      end
    endcase
  end

  always_comb begin
    out_o = '0;
    out_o.opcode = opcode;
    out_o.wait_mask = instr_q.wait_mask;
    out_o.signal_mask = instr_q.signal_mask;
    out_o.operands = instr_q.operands;
    out_o.index = d1_index_q[ProgAddrW-1:0];
    out_o.enqueue = !is_control;
    out_o.target_queue = instr_queue;
    out_o.base_value = base_value;
    out_o.fault = fault;
    out_o.cause = cause;

    case (opcode)
      OpBaseSet: begin
        out_o.base_write = 1'b1;
        out_o.base_dest = base_set_ops.dest;
        out_o.addend = base_set_ops.value;
      end
      OpBaseAdd: begin
        out_o.base_write = 1'b1;
        out_o.base_dest = base_add_ops.dest;
        out_o.addend = base_add_ops.increment;
      end
      OpLoad2d, OpStore2d: begin
        out_o.addend = ExtAddrW'(move_ops.offset);
        out_o.multiplier_a = move_ops.rows - 1'b1;
        out_o.multiplier_b = move_ops.tb_stride;
        out_o.ranges[0].enable = move_ops.rows != '0 && move_ops.row_words != '0;
        out_o.ranges[0].start = move_ops.tb_addr;
        out_o.ranges[0].kind = CountFixed;
        out_o.ranges[0].words = (SizeW + 1)'(move_ops.row_words);
      end
      OpGather: begin
        out_o.addend = ExtAddrW'(gather_ops.offset);
        out_o.multiplier_a = 12'(tokens_less_one);
        out_o.multiplier_b = gather_ops.tb_stride;
        out_o.ranges[0].enable = gather_ops.row_words != '0;
        out_o.ranges[0].start = gather_ops.tb_addr;
        out_o.ranges[0].kind = CountFixed;
        out_o.ranges[0].words = (SizeW + 1)'(gather_ops.row_words);
      end
      OpWeightLoad: out_o.addend = ExtAddrW'(weight_load_ops.offset);
      OpKvLoad: out_o.addend = ExtAddrW'(kv_load_ops.offset);
      OpKvAppend: begin
        out_o.addend = ExtAddrW'(kv_append_ops.offset);
        out_o.ranges[0].enable = 1'b1;
        out_o.ranges[0].start = kv_append_ops.tb_addr;
        out_o.ranges[0].kind = CountFixed;
        if (kv_append_ops.kind == KvKeys) begin
          out_o.ranges[0].words = (SizeW + 1)'(kv_append_ops.head_dim[7:2]);
        end else begin
          out_o.ranges[0].words = (SizeW + 1)'(step_i.tokens * kv_append_ops.head_dim[7:5]);
        end
      end
      OpDraftLoad: begin
        out_o.addend = ExtAddrW'(draft_load_ops.index_offset);
        out_o.size_a = draft_load_ops.k;
        out_o.size_b = draft_load_ops.n;
      end
      OpNmsCopy: begin
        out_o.addend = ExtAddrW'(nms_copy_ops.offset);
        out_o.ranges[0].enable = nms_copy_ops.words != '0;
        out_o.ranges[0].start = nms_copy_ops.tb_addr;
        out_o.ranges[0].kind = CountFixed;
        out_o.ranges[0].words = (SizeW + 1)'(nms_copy_ops.words);
      end
      OpMatmul: begin
        out_o.size_a = matmul_ops.k;
        out_o.size_b = matmul_ops.n;
        out_o.ranges[0].enable = 1'b1;
        out_o.ranges[0].start = matmul_ops.act_addr;
        out_o.ranges[0].kind = CountQuarterA;
        out_o.ranges[1].enable = 1'b1;
        out_o.ranges[1].start = matmul_ops.act_scale_addr;
        out_o.ranges[1].kind = CountFixed;
        out_o.ranges[1].words = 'd1;
        out_o.ranges[2].enable = matmul_ops.out_mode == OutToTb;
        out_o.ranges[2].start = matmul_ops.dest_addr;
        out_o.ranges[2].kind = CountSizeB;
      end
      OpVector: begin
        // Every row the function reads at src_a and src_b and writes at dest, as the vector
        // numerics lay them out. Only RMSNORM, ROPE, SWIGLU and ADD read src_b.
        out_o.size_a = vector_ops.length;
        out_o.ranges[0].enable = 1'b1;
        out_o.ranges[1].enable = vector_ops.func inside {VecRmsNorm, VecRope, VecSwiglu, VecAdd};
        out_o.ranges[2].enable = 1'b1;
        out_o.ranges[0].start = vector_ops.src_a;
        out_o.ranges[1].start = vector_ops.src_b;
        out_o.ranges[2].start = vector_ops.dest;
        out_o.ranges[0].kind = CountSizeA;
        out_o.ranges[1].kind = CountSizeA;
        out_o.ranges[2].kind = CountSizeA;
        case (vector_ops.func)
          VecRmsNorm: out_o.ranges[1].kind = CountEighthA;
          VecRope: begin
            out_o.ranges[1].kind  = CountRope;
            out_o.ranges[1].words = (SizeW + 1)'(vector_ops.imm[8:0]);
          end
          VecQuantize: out_o.ranges[2].kind = CountQuarterAOne;
          VecRequant: out_o.ranges[2].kind = CountQuarterA;
          VecToFp16: out_o.ranges[2].kind = CountHalfA;
          VecToFp32: out_o.ranges[0].kind = CountHalfA;
          VecTranspose: begin
            out_o.ranges[0].kind = vector_ops.imm[0] ? vector_channel_kind : vector_token_kind;
            out_o.ranges[2].kind = vector_ops.imm[0] ? vector_token_kind : vector_channel_kind;
          end
          VecCopy: begin
            out_o.ranges[0].kind = vector_channel_kind;
            out_o.ranges[2].kind = vector_channel_kind;
          end
          default: ;  // SWIGLU, SOFTMAX, ADD and SCALE: K FP32 rows in and out
        endcase
      end
      OpRotate: begin
        out_o.size_a = rotate_ops.length;
        out_o.ranges[0].enable = 1'b1;
        out_o.ranges[0].start = rotate_ops.src;
        out_o.ranges[0].kind = CountHalfA;
        out_o.ranges[1].enable = 1'b1;
        out_o.ranges[1].start = rotate_ops.dest;
        out_o.ranges[1].kind = CountQuarterAOne;
        out_o.ranges[2].enable = 1'b1;
        out_o.ranges[2].start = rotate_ops.work;
        out_o.ranges[2].kind = CountSizeA;
      end
      default: ;
    endcase
  end

  // Checks
  `FN_ASSERT(layer_marker_pulse_a, layer_marker_q |=> !layer_marker_q)
  `FN_ASSERT(no_start_while_busy_a, start_i |-> !busy_o)
  `FN_ASSERT(base_load_while_idle_a, base_load_i |-> !d1_valid_q)
  `FN_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `FN_ASSERT_KNOWN(fetch_request_known_a, fetch_request_o)
  `FN_ASSERT(end_stops_fetch_a, end_reached_q |-> !fetching_q)

endmodule
