// Streaming fast Walsh-Hadamard transform over runs of 2^k channel rows, two rows of eight tokens
// a step. Stage s pairs rows 2^s apart through a delay line of 2^(s-1) steps, and stages at or
// above k pass their input through. The pipeline advances only with input or while it flushes
// after the last step of a block, so the output stays in order.

`include "fn_assert.svh"

module fn_rot_fwht
  import fn_rot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic [2:0] k_i,
    input logic [2:0] k_next_i,

    input logic      in_valid_i,
    input logic      in_last_i,
    input int_step_t in_i,

    output logic       out_valid_o,
    output fwht_step_t out_o,
    output logic       idle_o
);

  localparam int unsigned Stages = RunLog2Max;
  localparam int unsigned CountW = 16;
  localparam int unsigned FlushW = 6;

  typedef logic [CountW-1:0] count_t;

  // Stage phase after a number of advances, each earlier active stage adding its delay line
  function automatic logic stage_first_half(int unsigned stage, count_t count, logic [2:0] k);
    count_t entry_offset;
    count_t position;
    entry_offset = count_t'(stage);
    for (int earlier = 1; earlier < Stages - 1; earlier++) begin
      if (earlier < stage && 3'(earlier) < k) begin
        entry_offset = entry_offset + count_t'(1 << (earlier - 1));
      end
    end
    position = count - entry_offset;
    return !position[stage-1];
  endfunction

  // Advance and flush
  logic advance;
  count_t advance_count_q, advance_count_d;
  logic [FlushW-1:0] flush_q;
  logic [FlushW-1:0] flush_length;

  // Flush covers the stage registers and the active delay lines
  assign flush_length = FlushW'(Stages - 2) + (FlushW'(1) << (k_i - 3'd1));
  assign advance = in_valid_i || flush_q != '0;

  always_comb begin
    advance_count_d = advance_count_q;
    if (clear_i) begin
      advance_count_d = '0;
    end else if (advance) begin
      advance_count_d = advance_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_count_q <= '0;
      flush_q <= '0;
    end else begin
      advance_count_q <= advance_count_d;
      if (clear_i) begin
        flush_q <= '0;
      end else if (in_valid_i && in_last_i) begin
        flush_q <= flush_length;
      end else if (flush_q != '0) begin
        flush_q <= flush_q - 1'b1;
      end
    end
  end

  // A stage takes the first half of each pair while bit stage-1 of its position is clear, the
  // position counting advances from the stage's first input. The phase and active flags are
  // registered from the next count and the next order, so the selects of the wide stage adders
  // start at flops.
  logic [Stages-1:1] active_q, first_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // The order resets to 1, where every stage is inactive and in its second half
      active_q <= '0;
      first_half_q <= '0;
    end else begin
      for (int stage = 1; stage < Stages; stage++) begin
        active_q[stage] <= 3'(stage) < k_next_i;
        first_half_q[stage] <= stage_first_half(stage, advance_count_d, k_next_i);
      end
    end
  end

  // Stage 0
  fwht_step_t stage_q[Stages];
  logic [Stages-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int token = 0; token < Tokens; token++) begin
        stage_q[0][0][token] <= FwhtW'(in_i[0][token]) + FwhtW'(in_i[1][token]);
        stage_q[0][1][token] <= FwhtW'(in_i[0][token]) - FwhtW'(in_i[1][token]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q[0] <= 1'b0;
    end else if (clear_i) begin
      tag_q[0] <= 1'b0;
    end else if (advance) begin
      tag_q[0] <= in_valid_i;
    end
  end

  // Stages 1 to 5, each entered a fixed number of advances after the step that it holds
  for (genvar stage = 1; stage < Stages; stage++) begin : g_stage
    localparam int unsigned Half = 1 << (stage - 1);

    logic active, first_half;
    fwht_step_t head, result, stored;
    logic head_tag, result_tag, stored_tag;
    fwht_step_t line_q[Half];
    logic [Half-1:0] line_tag_q;

    assign active = active_q[stage];
    assign first_half = first_half_q[stage];
    assign head = line_q[Half-1];
    assign head_tag = line_tag_q[Half-1];

    always_comb begin
      for (int row = 0; row < StepRows; row++) begin
        for (int token = 0; token < Tokens; token++) begin
          if (first_half) begin
            result[row][token] = head[row][token];
            stored[row][token] = stage_q[stage-1][row][token];
          end else begin
            result[row][token] = head[row][token] + stage_q[stage-1][row][token];
            stored[row][token] = head[row][token] - stage_q[stage-1][row][token];
          end
        end
      end
      result_tag = first_half ? head_tag : tag_q[stage-1];
      stored_tag = tag_q[stage-1];
      if (!active) begin
        result = stage_q[stage-1];
        result_tag = tag_q[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        stage_q[stage] <= result;
        line_q[0] <= stored;
        for (int index = 1; index < Half; index++) begin
          line_q[index] <= line_q[index-1];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_q[stage] <= 1'b0;
        line_tag_q   <= '0;
      end else if (clear_i) begin
        tag_q[stage] <= 1'b0;
        line_tag_q   <= '0;
      end else if (advance) begin
        tag_q[stage]  <= result_tag;
        line_tag_q[0] <= stored_tag;
        for (int index = 1; index < Half; index++) begin
          line_tag_q[index] <= line_tag_q[index-1];
        end
      end
    end
  end

  // Output: one pulse for each advance that brought a real step to the last register
  logic advanced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advanced_q <= 1'b0;
    end else if (clear_i) begin
      advanced_q <= 1'b0;
    end else begin
      advanced_q <= advance;
    end
  end

  assign out_valid_o = advanced_q && tag_q[Stages-1];
  assign out_o = stage_q[Stages-1];
  assign idle_o = flush_q == '0 && !out_valid_o;

  // Checks
  `FN_ASSERT(k_in_range_a, in_valid_i |-> k_i inside {[3'd1 : 3'd6]})
  `FN_ASSERT(no_input_while_flushing_a, in_valid_i |-> flush_q == '0)
  `FN_ASSERT_KNOWN(in_valid_known_a, in_valid_i)

  for (genvar stage = 1; stage < Stages; stage++) begin : g_phase_check
    `FN_ASSERT(active_a, active_q[stage] == (3'(stage) < k_i))
    `FN_ASSERT(first_half_a, first_half_q[stage] == stage_first_half(stage, advance_count_q, k_i))
  end

endmodule
