// Command and pass control of the vector unit. A command is taken only while the unit is idle,
// and four setup cycles derive its word counts, the softmax window and each token's kept rows
// from the step region.
// The command then runs its passes in order, and between two passes we wait until the lanes and
// the output queue have settled and the token unit has finished its per-token work. An abort of
// the command's context or a change of its epoch drops the command without a completion.

`include "fn_assert.svh"

module fn_vec_ctrl
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,
    output logic cpl_valid_o,
    output cpl_t cpl_o,

    input  epoch_t   [NumCtx-1:0] epoch_i,
    input  logic     [NumCtx-1:0] abort_i,
    output logic     [NumCtx-1:0] busy_o,
    input  step_t    [NumCtx-1:0] step_i,
    input  ctx_cfg_t [NumCtx-1:0] ctx_cfg_i,

    output command_t  command_o,
    output pass_cfg_t pass_o,
    output logic      pass_start_o,
    output logic      issue_o,
    input  logic      last_group_i,
    output logic      dropping_o,
    input  logic      settled_i,
    output logic      token_start_o,
    output finish_e   finish_o,
    input  logic      token_busy_i
);

  typedef enum logic [3:0] {
    StateIdle,
    StateSetup,
    StateOffsets,
    StateWindow,
    StateRelative,
    StateIssue,
    StateDrain,
    StateFinish,
    StateFinishWait,
    StateComplete,
    StateAbort
  } state_e;

  // Command registers
  state_e state_d, state_q;
  pass_e pass_d, pass_q;
  vector_ops_t ops_q;
  ctx_t ctx_q;
  epoch_t epoch_q;
  logic [RowW-1:0] count_q, channel_words_q, token_words_q;
  logic cmd_take;

  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign cmd_ready_o = alive_q && state_q == StateIdle;
  assign cmd_take = cmd_valid_i && cmd_ready_o;

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      ops_q   <= vector_ops_t'(cmd_i.operands);
      count_q <= RowW'(cmd_i.size_a);
      epoch_q <= cmd_i.epoch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else if (cmd_take) begin
      ctx_q <= cmd_i.ctx;
    end
  end

  vec_func_e func;

  assign func = ops_q.func;

  // Setup: word counts, window and token row offsets
  step_t step;
  logic [3:0] cap_log2;
  logic [NumCtx-1:0][LaneOffsetW-1:0] min_offset, min_offset_q;
  pos_calc_t floor_q, base_q, start_span_q, raw_start_q, window_start_q;
  pos_calc_t region_row_q, region_end_q;
  pos_calc_t [Tokens-1:0] span_q, raw_low_q, low_q, low_rel_q;
  tb_addr_t [Tokens-1:0] row_offset_q;
  logic [Tokens-1:0][Tokens-1:0] visible_q;
  logic [Tokens-1:0][PartialW-1:0] region_partial_q;

  assign step = step_i[ctx_q];
  assign cap_log2 = ctx_cfg_i[ctx_q].kv_cap_log2;

  // Lowest lane offset of each context's step, which sets the window start. It is registered
  // in every cycle because the step arrives late, and the step has been set for several cycles
  // when a command of it is taken.
  always_comb begin
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      min_offset[context_index] = step_i[context_index].region.lane_offset[0];
      for (int lane = 1; lane < Tokens; lane++) begin
        if (4'(lane) < step_i[context_index].tokens &&
            step_i[context_index].region.lane_offset[lane] < min_offset[context_index]) begin
          min_offset[context_index] = step_i[context_index].region.lane_offset[lane];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_offset_q <= '0;
    end else begin
      min_offset_q <= min_offset;
    end
  end

  always_ff @(posedge clk_i) begin
    case (state_q)
      StateSetup: begin
        case (ops_q.elem)
          ElemInt8: begin
            channel_words_q <= (count_q + RowW'(3)) >> 2;
            token_words_q   <= (count_q + RowW'(31)) >> 5;
          end
          ElemFp16: begin
            channel_words_q <= (count_q + RowW'(1)) >> 1;
            token_words_q   <= (count_q + RowW'(15)) >> 4;
          end
          default: begin
            channel_words_q <= count_q;
            token_words_q   <= (count_q + RowW'(7)) >> 3;
          end
        endcase
        floor_q <= PosCalcW'(step.floor);
        base_q <= PosCalcW'(step.region.base);
        // Spans with the lane offset folded in, so each low end is one sum
        start_span_q <= PosCalcW'(KvSpareSlots + 1) + pos_calc_t'(min_offset_q[ctx_q]) -
            (pos_calc_t'(1) <<< cap_log2);
        for (int token = 0; token < Tokens; token++) begin
          span_q[token] <= PosCalcW'(KvSpareSlots + 1) + pos_calc_t'(step.region.lane_offset[token]) -
              (pos_calc_t'(1) <<< cap_log2);
          region_partial_q[token] <= PartialW'(step.region.base) +
              PartialW'(step.region.slot_offset[token]);
        end
        visible_q <= step.region.visible;
      end
      StateOffsets: begin
        for (int token = 0; token < Tokens; token++) begin
          raw_low_q[token] <= base_q + span_q[token];
          row_offset_q[token] <= tb_addr_t'(token_words_q * RowW'(token));
        end
        raw_start_q <= base_q + start_span_q;
      end
      StateWindow: begin
        for (int token = 0; token < Tokens; token++) begin
          low_q[token] <= (raw_low_q[token] > floor_q) ? raw_low_q[token] : floor_q;
        end
        window_start_q <= (raw_start_q > floor_q) ? raw_start_q : floor_q;
      end
      StateRelative: begin
        for (int token = 0; token < Tokens; token++) begin
          low_rel_q[token] <= low_q[token] - window_start_q;
        end
        region_row_q <= base_q - window_start_q;
        region_end_q <= base_q + PosCalcW'(Tokens) - window_start_q;
      end
      default: ;
    endcase
  end

  assign command_o = '{
          ops: ops_q,
          count: count_q,
          channel_words: channel_words_q,
          token_words: token_words_q,
          row_offset: row_offset_q,
          start_partial: PartialW'(window_start_q),
          keep_low: low_rel_q,
          region_row: region_row_q,
          region_end: region_end_q,
          visible: visible_q,
          region_partial: region_partial_q
      };

  // Pass order
  function automatic pass_e first_pass(vec_func_e function_code);
    case (function_code)
      VecRmsNorm, VecSoftmax, VecQuantize: return PassReduce;
      VecTranspose, VecCopy: return PassMove;
      default: return PassMain;
    endcase
  endfunction

  logic finish_needed, last_pass;
  finish_e finish_kind;
  pass_e   following_pass;

  always_comb begin
    finish_needed = 1'b0;
    finish_kind = FinishRms;
    following_pass = PassMain;
    last_pass = 1'b1;
    case (func)
      VecRmsNorm: begin
        if (pass_q == PassReduce) begin
          finish_needed = 1'b1;
          last_pass = 1'b0;
        end
      end
      VecSoftmax: begin
        if (pass_q == PassReduce) begin
          finish_needed = 1'b1;
          finish_kind = FinishSoftmaxMax;
          following_pass = PassExp;
          last_pass = 1'b0;
        end else if (pass_q == PassExp) begin
          finish_needed = 1'b1;
          finish_kind = FinishSoftmaxSum;
          following_pass = PassNorm;
          last_pass = 1'b0;
        end
      end
      VecQuantize: begin
        if (pass_q == PassReduce) begin
          finish_needed = 1'b1;
          finish_kind = FinishQuantize;
          last_pass = 1'b0;
        end else if (pass_q == PassMain) begin
          following_pass = PassScale;
          last_pass = 1'b0;
        end
      end
      default: ;
    endcase
  end

  assign finish_o = finish_kind;

  // Output kind of each pass
  out_e out_kind;

  always_comb begin
    out_kind = OutFp32;
    case (pass_q)
      PassReduce, PassScale, PassMove: out_kind = OutNone;
      PassMain: begin
        if (func == VecToFp16) begin
          out_kind = OutFp16;
        end else if (func == VecQuantize || func == VecRequant) begin
          out_kind = OutInt8;
        end
      end
      default: ;
    endcase
  end

  // Lane settings of each half
  lane_cfg_t [1:0] lane_cfg;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      lane_cfg[half] = '{tap: TapMulA, add_uses_mul_b: 1'b0, add_subtract: 1'b0};
      case (func)
        VecRmsNorm: if (pass_q == PassMain) lane_cfg[half].tap = TapMulD;
        VecRope: begin
          lane_cfg[half].tap = TapAdd;
          lane_cfg[half].add_uses_mul_b = 1'b1;
          lane_cfg[half].add_subtract = half == 0;
        end
        VecAdd: begin
          lane_cfg[half].tap = TapAdd;
          lane_cfg[half].add_uses_mul_b = 1'b1;
        end
        VecSwiglu: lane_cfg[half].tap = TapMulE;
        VecSoftmax: begin
          if (pass_q == PassExp) begin
            lane_cfg[half].tap = TapExp;
            lane_cfg[half].add_uses_mul_b = 1'b1;
            lane_cfg[half].add_subtract = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  assign pass_o = '{pass: pass_q, out: out_kind, lane: lane_cfg};

  // Command sequence
  logic abort_hit, pass_start, token_start;

  assign abort_hit = !(state_q inside {StateIdle, StateAbort}) &&
      (abort_i[ctx_q] || epoch_i[ctx_q] != epoch_q);
  assign issue_o = state_q == StateIssue;
  assign dropping_o = state_q == StateAbort;

  always_comb begin
    state_d = state_q;
    pass_d = pass_q;
    pass_start = 1'b0;
    token_start = 1'b0;
    case (state_q)
      StateIdle: begin
        if (cmd_take) begin
          state_d = StateSetup;
        end
      end
      StateSetup: state_d = StateOffsets;
      StateOffsets: state_d = StateWindow;
      StateWindow: state_d = StateRelative;
      StateRelative: begin
        state_d = StateIssue;
        pass_d = first_pass(func);
        pass_start = 1'b1;
      end
      StateIssue: begin
        if (last_group_i) begin
          state_d = StateDrain;
        end
      end
      StateDrain: begin
        if (settled_i) begin
          if (finish_needed) begin
            state_d = StateFinish;
          end else if (last_pass) begin
            state_d = StateComplete;
          end else begin
            state_d = StateIssue;
            pass_d = following_pass;
            pass_start = 1'b1;
          end
        end
      end
      StateFinish: begin
        token_start = 1'b1;
        state_d = StateFinishWait;
      end
      StateFinishWait: begin
        if (!token_busy_i) begin
          state_d = StateIssue;
          pass_d = following_pass;
          pass_start = 1'b1;
        end
      end
      StateComplete: state_d = StateIdle;
      StateAbort: begin
        if (settled_i) begin
          state_d = StateIdle;
        end
      end
      default: state_d = StateIdle;
    endcase
    if (abort_hit) begin
      state_d = StateAbort;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      pass_q  <= PassMain;
    end else begin
      state_q <= state_d;
      pass_q  <= pass_d;
    end
  end

  assign pass_start_o = pass_start;
  assign token_start_o = token_start;

  // An abort in the completion cycle wins, so the context never sees a completion after it
  assign cpl_valid_o = state_q == StateComplete && !abort_hit;
  assign cpl_o = '{ctx: ctx_q, epoch: epoch_q};

  always_comb begin
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      busy_o[context_index] = state_q != StateIdle && ctx_q == ctx_t'(context_index);
    end
  end

  // Checks
  `FN_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_i)
  `FN_ASSERT(one_command_a, cmd_take |-> state_q == StateIdle)
  `FN_ASSERT(cpl_not_in_reset_a, cpl_valid_o |-> busy_o != '0)
  `FN_ASSERT(last_group_in_issue_a, last_group_i |-> state_q == StateIssue)

  // The partial sums rely on a softmax window that ends inside the region and on region slots
  // that hold no position above their slot
  logic region_ok;

  always_comb begin
    region_ok = step.position + pos_t'(step.tokens) <= step.region.base + pos_t'(Tokens);
    for (int slot = 0; slot < Tokens; slot++) begin
      if (step.region.base + pos_t'(slot) < step.position + pos_t'(step.tokens) &&
          step.region.slot_offset[slot] > LaneOffsetW'(slot)) begin
        region_ok = 1'b0;
      end
    end
  end

  `FN_ASSERT(softmax_region_a, state_q == StateSetup && func == VecSoftmax |-> region_ok)
  `FN_ASSERT(min_offset_settled_a,
             state_q == StateSetup |-> min_offset_q[ctx_q] == min_offset[ctx_q])

endmodule
