// Exponent and maximum tracking of the rotation unit. Every beat that leaves the output lanes
// raises the block exponents of the pass that will read its channels next, or, when no later
// pass reads them, the per-token absolute maxima that the quantization scale is formed from.

`include "fn_assert.svh"

module fn_rot_track
  import fn_fp_pkg::*;
  import fn_rot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic drop_i,

    input logic                upper_active_i,
    input logic [   SpanW-1:0] upper_span_i,
    input logic                lower_active_i,
    input logic [ChannelW-1:0] lower_start_i,
    input logic                pass_lower_i,

    input logic                       valid_i,
    input post_tag_t                  tag_i,
    input fp32_t     [StepValues-1:0] value_i,

    output logic  [Tokens-1:0][7:0] exponent_upper_o,
    output logic  [Tokens-1:0][7:0] exponent_lower_o,
    output fp32_t [Tokens-1:0]      amax_o
);

  logic to_upper, to_lower, to_max;
  logic [Tokens-1:0][7:0] exponent_upper_q, exponent_lower_q;
  fp32_t [Tokens-1:0] amax_q;

  // Destination of a beat
  always_comb begin
    to_upper = 1'b0;
    to_lower = 1'b0;
    to_max   = 1'b0;
    if (valid_i && !drop_i) begin
      if (tag_i.kind == KindCopy) begin
        if (upper_active_i && SpanW'(tag_i.channel) < upper_span_i) begin
          to_upper = 1'b1;
        end else if (lower_active_i && tag_i.channel >= lower_start_i) begin
          to_lower = 1'b1;
        end
      end else if (tag_i.kind == KindRotate) begin
        if (!pass_lower_i && lower_active_i && tag_i.channel >= lower_start_i) begin
          to_lower = 1'b1;
        end else begin
          to_max = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      exponent_upper_q <= '0;
      exponent_lower_q <= '0;
      amax_q <= '0;
    end else begin
      for (int token = 0; token < Tokens; token++) begin
        logic [7:0] exponent;
        fp32_t magnitude;
        exponent = value_i[token].exponent > value_i[Tokens+token].exponent ?
            value_i[token].exponent : value_i[Tokens+token].exponent;
        magnitude = {1'b0, value_i[token][30:0]} > {1'b0, value_i[Tokens+token][30:0]} ?
            {1'b0, value_i[token][30:0]} : {1'b0, value_i[Tokens+token][30:0]};
        if (to_upper && exponent > exponent_upper_q[token]) begin
          exponent_upper_q[token] <= exponent;
        end
        if (to_lower && exponent > exponent_lower_q[token]) begin
          exponent_lower_q[token] <= exponent;
        end
        if (to_max && magnitude > amax_q[token]) begin
          amax_q[token] <= magnitude;
        end
      end
    end
  end

  assign exponent_upper_o = exponent_upper_q;
  assign exponent_lower_o = exponent_lower_q;
  assign amax_o = amax_q;

  // Checks
  `FN_ASSERT_KNOWN(valid_known_a, valid_i)
  `FN_ASSERT(one_destination_a, $onehot0({to_upper, to_lower, to_max}))
  `FN_ASSERT(no_beat_on_clear_a, clear_i |-> !valid_i || drop_i)

endmodule
