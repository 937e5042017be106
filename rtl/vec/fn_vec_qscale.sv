// Per-token quantization scale, one token a cycle through one pipeline: sc = amax x INV_127,
// h = fp16(sc) and inv = rcp(fp32(h)). The vector unit's token unit runs QUANTIZE with it and
// the rotation unit its own quantization, so both use the same pieces. An abort lets a started
// run finish, which takes a few tens of cycles.

`include "fn_assert.svh"

module fn_vec_qscale
  import fn_fp_pkg::*;
  import fn_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               start_i,
    input  logic  [Tokens-1:0] token_used_i,
    input  fp32_t [Tokens-1:0] amax_i,
    output logic               busy_o,
    output fp16_t [Tokens-1:0] scale_o,
    output fp32_t [Tokens-1:0] inverse_o
);

  localparam int unsigned TokenW = $clog2(Tokens);

  logic issuing_q;
  logic [TokenW-1:0] issue_token_q, half_token_q, inverse_token_q;
  logic [  TokenW:0] pending_q;
  logic [TokenW-1:0] sc_token_q;

  // Scale, FP16, back to FP32, reciprocal
  logic sc_valid, half_valid, back_valid, inverse_valid;
  fp32_t sc, back, inverse;
  fp16_t half;

  fn_fp32_mul u_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(issuing_q),
      .used_i(token_used_i[issue_token_q]),
      .a_i(amax_i[issue_token_q]),
      .b_i(InvInt8Max),
      .valid_o(sc_valid),
      .result_o(sc)
  );

  fn_fp32_to_fp16 u_half (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(sc_valid),
      .used_i(token_used_i[sc_token_q]),
      .value_i(sc),
      .valid_o(half_valid),
      .result_o(half)
  );

  fn_fp16_to_fp32 u_back (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(half_valid),
      .used_i(token_used_i[half_token_q]),
      .value_i(half),
      .valid_o(back_valid),
      .result_o(back)
  );

  fn_vec_rcp u_rcp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(back_valid),
      .value_i(back),
      .valid_o(inverse_valid),
      .result_o(inverse)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      issue_token_q <= '0;
      half_token_q <= '0;
      inverse_token_q <= '0;
      pending_q <= '0;
      sc_token_q <= '0;
    end else begin
      if (start_i) begin
        issuing_q <= 1'b1;
        issue_token_q <= '0;
        half_token_q <= '0;
        inverse_token_q <= '0;
        sc_token_q <= '0;
        pending_q <= (TokenW + 1)'(Tokens);
      end else if (issuing_q) begin
        issue_token_q <= issue_token_q + 1'b1;
        if (issue_token_q == TokenW'(Tokens - 1)) begin
          issuing_q <= 1'b0;
        end
      end
      // Token entering the FP16 conversion, read only by its checks
      if (sc_valid) begin
        sc_token_q <= sc_token_q + 1'b1;
      end
      if (half_valid) begin
        half_token_q <= half_token_q + 1'b1;
      end
      if (inverse_valid) begin
        inverse_token_q <= inverse_token_q + 1'b1;
        pending_q <= pending_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (half_valid) begin
      scale_o[half_token_q] <= half;
    end
    if (inverse_valid) begin
      inverse_o[inverse_token_q] <= inverse;
    end
  end

  assign busy_o = issuing_q || pending_q != '0;

  `FN_ASSERT(start_when_idle_a, start_i |-> !busy_o)

endmodule
