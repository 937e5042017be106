// Per-token reductions of the vector unit and the scalar work between its passes. Lane results
// are added into 16 partial sums per token lane, and running maxima follow the max reductions.
// Between passes a small sequencer combines the partials in the fixed tree order and derives the
// factor of the next pass (1/rms, the softmax maximum or 1/sum, or the quantization scale).

`include "fn_assert.svh"

module fn_vec_token
  import fn_fp_pkg::*;
  import fn_vec_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  fp32_t                              max_init_i,
    input  logic                               acc_valid_i,
    input  logic                               acc_second_i,
    input  logic    [       1:0][PartialW-1:0] acc_index_i,
    input  logic    [ Lanes-1:0]               acc_write_i,
    input  fp32_t   [ Lanes-1:0]               acc_value_i,
    input  logic    [ Lanes-1:0]               max_valid_i,
    input  fp32_t   [ Lanes-1:0]               max_value_i,
    input  logic                               start_i,
    input  finish_e                            finish_i,
    input  logic    [  RowW-1:0]               count_i,
    input  logic    [Tokens-1:0]               token_used_i,
    input  fp32_t                              epsilon_i,
    output logic                               busy_o,
    output logic                               rcp_valid_o,
    output fp32_t   [Tokens-1:0]               rcp_value_o,
    input  logic                               rcp_valid_i,
    input  fp32_t   [Tokens-1:0]               rcp_value_i,
    output fp32_t   [Tokens-1:0]               factor_o,
    output fp16_t   [Tokens-1:0]               scale_o
);

  localparam int unsigned A = FP32_ADD_LATENCY;
  localparam int unsigned TokenW = $clog2(Tokens);

  typedef enum logic [3:0] {
    StateIdle,
    StateTree,
    StateTreeWait,
    StateCountRcp,
    StateMeanSquare,
    StateEpsilon,
    StateRsqrt,
    StateSumRcp,
    StateQuant,
    StateWait
  } state_e;

  state_e state_d, state_q;
  finish_e finish_d, finish_q;
  logic [PartialW-1:0] tree_index_d, tree_index_q;
  logic [PartialW-1:0] tree_span_d, tree_span_q;
  logic [2:0] pending_d, pending_q;

  // Partials and maxima
  fp32_t partial_q[Partials][Tokens];
  fp32_t max_q[Lanes];
  fp32_t factor_d[Tokens], factor_q[Tokens];
  fp16_t scale_d[Tokens], scale_q[Tokens];

  // Adders: accumulation, tree and epsilon
  typedef struct packed {
    logic valid;
    logic [PartialW-1:0] index;
    logic [Tokens-1:0] write;
  } writeback_t;

  logic [1:0] adder_valid;
  fp32_t adder_a[2][Tokens], adder_b[2][Tokens];
  logic [1:0][Tokens-1:0] adder_out_valid;
  fp32_t adder_out[2][Tokens];
  writeback_t [1:0] writeback_in, writeback_out;
  logic tree_issue, epsilon_issue;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      adder_valid[half] = acc_valid_i && (half == 0 || acc_second_i);
      writeback_in[half].valid = adder_valid[half];
      writeback_in[half].index = acc_index_i[half];
      writeback_in[half].write = acc_write_i[half*Tokens+:Tokens];
      for (int token = 0; token < Tokens; token++) begin
        adder_a[half][token] = partial_q[writeback_in[half].index][token];
        adder_b[half][token] = acc_value_i[half*Tokens+token];
      end
    end
    if (tree_issue) begin
      adder_valid[0] = 1'b1;
      writeback_in[0].valid = 1'b1;
      writeback_in[0].index = tree_index_q;
      writeback_in[0].write = '1;
      for (int token = 0; token < Tokens; token++) begin
        adder_a[0][token] = partial_q[tree_index_q][token];
        adder_b[0][token] = partial_q[tree_index_q+tree_span_q][token];
      end
    end
    if (epsilon_issue) begin
      adder_valid[0] = 1'b1;
      writeback_in[0].valid = 1'b1;
      writeback_in[0].index = '0;
      writeback_in[0].write = '1;
      for (int token = 0; token < Tokens; token++) begin
        adder_a[0][token] = factor_q[token];
        adder_b[0][token] = epsilon_i;
      end
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar token = 0; token < Tokens; token++) begin : g_token
      fn_fp32_add u_adder (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .valid_i(adder_valid[half]),
          .used_i(token_used_i[token]),
          .a_i(adder_a[half][token]),
          .b_i(adder_b[half][token]),
          .subtract_i(1'b0),
          .valid_o(adder_out_valid[half][token]),
          .result_o(adder_out[half][token])
      );
    end

    fn_vec_delay #(
        .WIDTH($bits(writeback_t)),
        .DEPTH(A)
    ) u_writeback_delay (
        .clk_i (clk_i),
        .data_i(writeback_in[half]),
        .data_o(writeback_out[half])
    );
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      for (int index = 0; index < Partials; index++) begin
        for (int token = 0; token < Tokens; token++) begin
          partial_q[index][token] <= FpPosZero;
        end
      end
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (adder_out_valid[half][0]) begin
          for (int token = 0; token < Tokens; token++) begin
            if (writeback_out[half].write[token]) begin
              partial_q[writeback_out[half].index][token] <= adder_out[half][token];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (clear_i) begin
        max_q[lane] <= max_init_i;
      end else if (max_valid_i[lane]) begin
        max_q[lane] <= max_select(max_q[lane], max_value_i[lane]);
      end
    end
  end

  // Scalar units
  logic mul_valid, mul_out_valid, rsqrt_valid, rsqrt_out_valid;
  fp32_t mul_a[Tokens], mul_b[Tokens];
  fp32_t mul_out;
  logic  mul_valid_q;
  fp32_t mul_a_q, mul_b_q;
  logic [TokenW-1:0] mul_issue_token_q, mul_done_token_q;
  logic rsqrt_in_valid_q;
  fp32_t rsqrt_in_q, rsqrt_out;
  logic [TokenW-1:0] rsqrt_issue_token_q, rsqrt_done_token_q;

  // One multiplier and one reciprocal square root take the tokens in turn, since each runs at
  // most once per command. Their operands are registered because the state decode and the token
  // select do not fit in front of a multiplier's first stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_issue_token_q <= '0;
      mul_done_token_q <= '0;
    end else begin
      mul_valid_q <= mul_valid;
      if (mul_valid) begin
        mul_issue_token_q <= mul_issue_token_q + 1'b1;
      end
      if (mul_out_valid) begin
        mul_done_token_q <= mul_done_token_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    mul_a_q <= mul_a[mul_issue_token_q];
    mul_b_q <= mul_b[mul_issue_token_q];
  end

  fn_fp32_mul u_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(mul_valid_q),
      .used_i(token_used_i[mul_issue_token_q-1'b1]),
      .a_i(mul_a_q),
      .b_i(mul_b_q),
      .valid_o(mul_out_valid),
      .result_o(mul_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsqrt_in_valid_q <= 1'b0;
      rsqrt_issue_token_q <= '0;
      rsqrt_done_token_q <= '0;
    end else begin
      rsqrt_in_valid_q <= rsqrt_valid;
      if (rsqrt_valid) begin
        rsqrt_issue_token_q <= rsqrt_issue_token_q + 1'b1;
      end
      if (rsqrt_out_valid) begin
        rsqrt_done_token_q <= rsqrt_done_token_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rsqrt_in_q <= partial_q[0][rsqrt_issue_token_q];
  end

  fn_vec_rsqrt u_rsqrt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(rsqrt_in_valid_q),
      .value_i(rsqrt_in_q),
      .valid_o(rsqrt_out_valid),
      .result_o(rsqrt_out)
  );

  // Quantization scale, the same pipeline as the rotation unit's
  logic quant_start, quant_busy;
  fp16_t [Tokens-1:0] quant_scale;
  fp32_t [Tokens-1:0] quant_amax, quant_inverse;

  always_comb begin
    for (int token = 0; token < Tokens; token++) begin
      quant_amax[token] = factor_q[token];
    end
  end

  fn_vec_qscale u_qscale (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(quant_start),
      .token_used_i(token_used_i),
      .amax_i(quant_amax),
      .busy_o(quant_busy),
      .scale_o(quant_scale),
      .inverse_o(quant_inverse)
  );

  // Sequencer
  logic mul_issue, rsqrt_issue;
  fp32_t count_fp32;

  assign count_fp32 = count_to_fp32(count_i);

  always_comb begin
    state_d = state_q;
    finish_d = finish_q;
    tree_index_d = tree_index_q;
    tree_span_d = tree_span_q;
    pending_d = pending_q;
    tree_issue = 1'b0;
    epsilon_issue = 1'b0;
    mul_issue = 1'b0;
    rsqrt_issue = 1'b0;
    quant_start = 1'b0;
    rcp_valid_o = 1'b0;
    for (int token = 0; token < Tokens; token++) begin
      factor_d[token] = factor_q[token];
      scale_d[token] = scale_q[token];
      rcp_value_o[token] = factor_q[token];
      mul_a[token] = partial_q[0][token];
      mul_b[token] = factor_q[token];
    end

    case (state_q)
      StateIdle: begin
        if (start_i) begin
          finish_d = finish_i;
          tree_index_d = '0;
          tree_span_d = PartialW'(Partials / 2);
          case (finish_i)
            FinishSoftmaxMax: begin
              for (int token = 0; token < Tokens; token++) begin
                factor_d[token] = max_select(max_q[token], max_q[Tokens+token]);
              end
              state_d = StateWait;
            end
            FinishQuantize: begin
              for (int token = 0; token < Tokens; token++) begin
                factor_d[token] = max_select(max_q[token], max_q[Tokens+token]);
              end
              state_d = StateQuant;
            end
            default: state_d = StateTree;
          endcase
        end
      end

      // Partials in the fixed tree order, one level at a time
      StateTree: begin
        tree_issue   = 1'b1;
        tree_index_d = tree_index_q + 1'b1;
        if (tree_index_q == tree_span_q - 1'b1) begin
          state_d = StateTreeWait;
        end
      end

      StateTreeWait: begin
        if (writeback_out[0].valid && writeback_out[0].index == tree_span_q - 1'b1) begin
          tree_index_d = '0;
          tree_span_d  = tree_span_q >> 1;
          if (tree_span_q == PartialW'(1)) begin
            state_d   = (finish_q == FinishRms) ? StateCountRcp : StateSumRcp;
            pending_d = 3'd0;
          end else begin
            state_d = StateTree;
          end
        end
      end

      StateCountRcp: begin
        if (pending_q == 3'd0) begin
          rcp_valid_o = 1'b1;
          for (int token = 0; token < Tokens; token++) begin
            rcp_value_o[token] = count_fp32;
          end
          pending_d = 3'd1;
        end else if (rcp_valid_i) begin
          for (int token = 0; token < Tokens; token++) begin
            factor_d[token] = rcp_value_i[token];
          end
          state_d   = StateMeanSquare;
          pending_d = 3'd0;
        end
      end

      StateMeanSquare: begin
        if (pending_q == 3'd0) begin
          mul_issue = 1'b1;
          if (mul_issue_token_q == TokenW'(Tokens - 1)) begin
            pending_d = 3'd1;
          end
        end
        if (mul_out_valid) begin
          factor_d[mul_done_token_q] = mul_out;
          if (mul_done_token_q == TokenW'(Tokens - 1)) begin
            state_d   = StateEpsilon;
            pending_d = 3'd0;
          end
        end
      end

      StateEpsilon: begin
        if (pending_q == 3'd0) begin
          epsilon_issue = 1'b1;
          pending_d = 3'd1;
        end else if (writeback_out[0].valid) begin
          state_d   = StateRsqrt;
          pending_d = 3'd0;
        end
      end

      StateRsqrt: begin
        if (pending_q == 3'd0) begin
          rsqrt_issue = 1'b1;
          if (rsqrt_issue_token_q == TokenW'(Tokens - 1)) begin
            pending_d = 3'd1;
          end
        end
        if (rsqrt_out_valid) begin
          factor_d[rsqrt_done_token_q] = rsqrt_out;
          if (rsqrt_done_token_q == TokenW'(Tokens - 1)) begin
            state_d = StateWait;
          end
        end
      end

      StateSumRcp: begin
        if (pending_q == 3'd0) begin
          rcp_valid_o = 1'b1;
          for (int token = 0; token < Tokens; token++) begin
            rcp_value_o[token] = partial_q[0][token];
          end
          pending_d = 3'd1;
        end else if (rcp_valid_i) begin
          for (int token = 0; token < Tokens; token++) begin
            factor_d[token] = rcp_value_i[token];
          end
          state_d = StateWait;
        end
      end

      StateQuant: begin
        if (pending_q == 3'd0) begin
          quant_start = 1'b1;
          pending_d   = 3'd1;
        end else if (!quant_busy) begin
          for (int token = 0; token < Tokens; token++) begin
            factor_d[token] = quant_inverse[token];
            scale_d[token]  = quant_scale[token];
          end
          state_d = StateWait;
        end
      end

      // One idle cycle so the factor is registered before the next pass reads it
      StateWait: begin
        state_d   = StateIdle;
        pending_d = 3'd0;
      end

      default: state_d = StateIdle;
    endcase
  end

  assign mul_valid   = mul_issue;
  assign rsqrt_valid = rsqrt_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      finish_q <= FinishRms;
      tree_index_q <= '0;
      tree_span_q <= '0;
      pending_q <= '0;
    end else begin
      state_q <= state_d;
      finish_q <= finish_d;
      tree_index_q <= tree_index_d;
      tree_span_q <= tree_span_d;
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int token = 0; token < Tokens; token++) begin
      factor_q[token] <= factor_d[token];
      scale_q[token]  <= scale_d[token];
    end
  end

  assign busy_o = state_q != StateIdle || start_i;

  always_comb begin
    for (int token = 0; token < Tokens; token++) begin
      factor_o[token] = factor_q[token];
      scale_o[token]  = scale_q[token];
    end
  end

  `FN_ASSERT(start_when_idle_a, start_i |-> state_q == StateIdle)
  `FN_ASSERT(no_accumulate_while_busy_a, acc_valid_i |-> state_q == StateIdle)
  `FN_ASSERT(rsqrt_result_expected_a, rsqrt_out_valid |-> state_q == StateRsqrt)
  `FN_ASSERT(mul_result_expected_a, mul_out_valid |-> state_q == StateMeanSquare)
  `FN_ASSERT(quant_start_idle_a, quant_start |-> !quant_busy)

endmodule
