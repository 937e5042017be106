// Input conversion of the rotation unit: two loaded FP32 rows of eight tokens a beat become
// 20-fraction-bit integers with each token's block exponent. The shift, the rounding to nearest
// even and the sign each take a register step, and a clear drops every beat on its way.

`include "fn_assert.svh"

module fn_rot_convert
  import fn_pkg::*;
  import fn_rot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic [Tokens-1:0][7:0] exponent_i,

    input logic                 in_valid_i,
    input logic                 in_last_i,
    input word_t [StepRows-1:0] in_i,

    output logic      out_valid_o,
    output logic      out_last_o,
    output int_step_t out_o,
    output logic      busy_o
);

  logic load_valid_q, load_last_q, shift_valid_q, shift_last_q, convert_valid_q, convert_last_q;
  logic signed_valid_q, signed_last_q;
  word_t [StepRows-1:0] load_rows_q;
  block_shift_t [StepRows-1:0][Tokens-1:0] shift_rows_q;
  block_int_t [StepRows-1:0][Tokens-1:0] convert_q;
  int_step_t signed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      shift_valid_q <= 1'b0;
      convert_valid_q <= 1'b0;
      signed_valid_q <= 1'b0;
    end else begin
      load_valid_q <= in_valid_i && !clear_i;
      shift_valid_q <= load_valid_q && !clear_i;
      convert_valid_q <= shift_valid_q && !clear_i;
      signed_valid_q <= convert_valid_q && !clear_i;
    end
  end

  // Loaded rows, the shift and rounding to block floating point, then the sign
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      load_last_q <= in_last_i;
      load_rows_q <= in_i;
    end
    if (load_valid_q) begin
      shift_last_q <= load_last_q;
      for (int row = 0; row < StepRows; row++) begin
        for (int token = 0; token < Tokens; token++) begin
          shift_rows_q[row][token] <=
              block_shift(load_rows_q[row][32*token+:32], exponent_i[token]);
        end
      end
    end
    if (shift_valid_q) begin
      convert_last_q <= shift_last_q;
      for (int row = 0; row < StepRows; row++) begin
        for (int token = 0; token < Tokens; token++) begin
          convert_q[row][token] <= block_round(shift_rows_q[row][token]);
        end
      end
    end
    if (convert_valid_q) begin
      signed_last_q <= convert_last_q;
      for (int row = 0; row < StepRows; row++) begin
        for (int token = 0; token < Tokens; token++) begin
          signed_q[row][token] <= convert_q[row][token].sign ?
              -signed'({1'b0, convert_q[row][token].magnitude}) :
              signed'({1'b0, convert_q[row][token].magnitude});
        end
      end
    end
  end

  assign out_valid_o = signed_valid_q && !clear_i;
  assign out_last_o = signed_last_q;
  assign out_o = signed_q;
  assign busy_o = load_valid_q || shift_valid_q || convert_valid_q || signed_valid_q;

  // Checks
  `FN_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `FN_ASSERT(exponent_stable_a, busy_o |-> $stable(exponent_i))

endmodule
