// Vector unit: RMSNorm, rotary embedding, SwiGLU, softmax, residual add, quantization, format
// conversion, transpose and copy over TB channel rows, two rows of eight tokens per cycle.
// A command runs as one to three passes over its rows. Each pass streams read groups through
// sixteen fixed-latency FP32 lanes into a reserved output queue, and between passes the token
// unit turns the reductions into per-token factors. One command runs at a time.

`include "fn_assert.svh"

module fn_vec
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_fp_pkg::*;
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

    output logic      [3:0] spad_rd_valid_o,
    input  logic      [3:0] spad_rd_ready_i,
    output spad_req_t [3:0] spad_rd_o,
    input  logic      [3:0] spad_rd_rsp_valid_i,
    input  spad_rsp_t [3:0] spad_rd_rsp_i,
    output logic      [1:0] spad_wr_valid_o,
    input  logic      [1:0] spad_wr_ready_i,
    output spad_req_t [1:0] spad_wr_o,
    input  logic      [1:0] spad_wr_done_i
);

  localparam int unsigned QuietCycles = FP32_ADD_LATENCY + FormatLatency + 2;
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);
  localparam int unsigned InflightW = 8;

  // Command and pass control
  command_t command;
  pass_cfg_t pass_cfg;
  pass_e pass;
  vec_func_e func;
  logic pass_start, issue, last_group, dropping, settled;
  logic token_busy, token_start;
  finish_e finish_kind;

  assign pass = pass_cfg.pass;
  assign func = command.ops.func;

  fn_vec_ctrl u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i(cmd_i),
      .cpl_valid_o(cpl_valid_o),
      .cpl_o(cpl_o),
      .epoch_i(epoch_i),
      .abort_i(abort_i),
      .busy_o(busy_o),
      .step_i(step_i),
      .ctx_cfg_i(ctx_cfg_i),
      .command_o(command),
      .pass_o(pass_cfg),
      .pass_start_o(pass_start),
      .issue_o(issue),
      .last_group_i(last_group),
      .dropping_o(dropping),
      .settled_i(settled),
      .token_start_o(token_start),
      .finish_o(finish_kind),
      .token_busy_i(token_busy)
  );

  // Token lanes in use by the running command's step, for the checks of the arithmetic units
  logic [Tokens-1:0] token_used;

  always_comb begin
    token_used = '0;
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      for (int token = 0; token < Tokens; token++) begin
        if (busy_o[context_index] && 4'(token) < step_i[context_index].tokens) begin
          token_used[token] = 1'b1;
        end
      end
    end
  end

  // Read groups and lane feed
  logic read_idle, read_take, queue_release, transpose_ready, output_idle;
  logic [QueueCountW-1:0] queue_free;
  read_group_t read_group;
  logic operand_valid;
  operand_t [Lanes-1:0] operand;
  logic [Lanes-1:0] mask;
  logic [1:0][PartialW-1:0] partial;
  fp32_t [Tokens-1:0] factor;
  fp16_t [Tokens-1:0] token_scale;

  fn_vec_feed u_feed (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .command_i(command),
      .pass_i(pass_cfg),
      .issue_i(issue),
      .last_group_o(last_group),
      .dropping_i(dropping),
      .idle_o(read_idle),
      .release_i(queue_release),
      .queue_free_i(queue_free),
      .transpose_ready_i(transpose_ready),
      .take_o(read_take),
      .group_o(read_group),
      .factor_i(factor),
      .token_used_i(token_used),
      .operand_valid_o(operand_valid),
      .operand_o(operand),
      .mask_o(mask),
      .partial_o(partial),
      .spad_rd_valid_o(spad_rd_valid_o),
      .spad_rd_ready_i(spad_rd_ready_i),
      .spad_rd_o(spad_rd_o),
      .spad_rd_rsp_valid_i(spad_rd_rsp_valid_i),
      .spad_rd_rsp_i(spad_rd_rsp_i)
  );

  // Lanes
  logic [Lanes-1:0] rcp_valid, tap_valid, out_valid;
  fp32_t [Lanes-1:0] rcp_out, tap_out, out_fp32;
  fp16_t [Lanes-1:0] out_fp16;
  logic signed [Lanes-1:0][7:0] out_int8;
  logic token_rcp_valid;
  fp32_t [Tokens-1:0] token_rcp_value;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned Half = lane / Tokens;
    localparam int unsigned Token = lane % Tokens;

    fn_vec_lane u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .cfg_i(pass_cfg.lane[Half]),
        .valid_i(operand_valid),
        .used_i(token_used[Token]),
        .a1_i(operand[lane].a1),
        .b1_i(operand[lane].b1),
        .a2_i(operand[lane].a2),
        .b2_i(operand[lane].b2),
        .side_i(operand[lane].side),
        .mask_i(mask[lane] && func == VecSoftmax),
        .token_rcp_valid_i(token_rcp_valid && Half == 0),
        .token_rcp_i(token_rcp_value[Token]),
        .rcp_valid_o(rcp_valid[lane]),
        .rcp_o(rcp_out[lane]),
        .tap_valid_o(tap_valid[lane]),
        .tap_o(tap_out[lane]),
        .out_valid_o(out_valid[lane]),
        .out_fp32_o(out_fp32[lane]),
        .out_fp16_o(out_fp16[lane]),
        .out_int8_o(out_int8[lane])
    );
  end

  // Lane occupancy and quiet time before a pass boundary
  logic [InflightW-1:0] inflight_q;
  logic [QuietW-1:0] quiet_q;
  logic lanes_active;

  assign lanes_active = operand_valid || inflight_q != '0 || tap_valid[0] || out_valid[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      quiet_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(operand_valid) - InflightW'(tap_valid[0]);
      if (lanes_active || read_take) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietW'(QuietCycles)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  assign settled = read_idle && !lanes_active && quiet_q == QuietW'(QuietCycles) && output_idle &&
      !token_busy;

  // Reductions
  localparam int unsigned ExpTapLatency = FP32_MUL_LATENCY + FP32_ADD_LATENCY + ExpLatency;

  logic [RowW:0] result_row_q;
  logic result_second;
  logic [Lanes-1:0] mask_at_tap, max_valid;
  logic acc_valid;
  logic [1:0][PartialW-1:0] acc_index;
  logic [Lanes-1:0] acc_write;

  assign result_second = (result_row_q + 1'b1) < {1'b0, command.count};

  // The mask and the partial sums come a cycle after the operands, so their delays are one short
  fn_vec_delay #(
      .WIDTH(Lanes),
      .DEPTH(FP32_MUL_LATENCY - 1)
  ) u_mask_delay (
      .clk_i (clk_i),
      .data_i(mask),
      .data_o(mask_at_tap)
  );

  typedef struct packed {
    logic valid;
    logic [1:0][PartialW-1:0] partial;
    logic [Lanes-1:0] mask;
  } exp_side_t;

  logic operand_valid_q;
  exp_side_t exp_side, exp_side_at_tap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= operand_valid;
    end
  end

  assign exp_side = '{valid: operand_valid_q, partial: partial, mask: mask};

  fn_vec_delay #(
      .WIDTH($bits(exp_side_t)),
      .DEPTH(ExpTapLatency - 1)
  ) u_exp_side_delay (
      .clk_i (clk_i),
      .data_i(exp_side),
      .data_o(exp_side_at_tap)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_row_q <= '0;
    end else if (pass_start) begin
      result_row_q <= '0;
    end else begin
      result_row_q <= result_row_q + ((RowW + 1)'(tap_valid[0]) << 1);
    end
  end

  // Softmax sums each row into the partial of its position, and a token writes only the rows it
  // keeps. Region rows of one position then never meet in a partial, because a token keeps at
  // most one of them, and the masked ones leave the partial as it is, which is what adding +0
  // does.
  assign acc_valid = tap_valid[0] && !dropping &&
      ((func == VecRmsNorm && pass == PassReduce) || (func == VecSoftmax && pass == PassExp));

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      acc_index[half] = (func == VecSoftmax) ? exp_side_at_tap.partial[half] :
          PartialW'(result_row_q) + PartialW'(half);
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      acc_write[lane] = func != VecSoftmax || !exp_side_at_tap.mask[lane];
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      max_valid[lane] = tap_valid[0] && !dropping && pass == PassReduce &&
          (func == VecQuantize || (func == VecSoftmax && !mask_at_tap[lane])) &&
          (lane < Tokens || result_second);
    end
  end

  fn_vec_token u_token (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(pass_start),
      .max_init_i(func == VecQuantize ? FpPosZero : FpNegInf),
      .acc_valid_i(acc_valid),
      .acc_second_i(result_second),
      .acc_index_i(acc_index),
      .acc_write_i(acc_write),
      .acc_value_i(tap_out),
      .max_valid_i(max_valid),
      .max_value_i(tap_out),
      .start_i(token_start),
      .finish_i(finish_kind),
      .count_i(command.count),
      .token_used_i(token_used),
      .epsilon_i(command.ops.imm),
      .busy_o(token_busy),
      .rcp_valid_o(token_rcp_valid),
      .rcp_value_o(token_rcp_value),
      .rcp_valid_i(rcp_valid[0]),
      .rcp_value_i(rcp_out[Tokens-1:0]),
      .factor_o(factor),
      .scale_o(token_scale)
  );

  // Output queue and write lanes
  fn_vec_output u_output (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .command_i(command),
      .pass_i(pass_cfg),
      .pass_start_i(pass_start),
      .dropping_i(dropping),
      .take_i(read_take),
      .group_i(read_group),
      .scale_i(token_scale),
      .result_valid_i(out_valid[0]),
      .result_fp32_i(out_fp32),
      .result_fp16_i(out_fp16),
      .result_int8_i(out_int8),
      .release_o(queue_release),
      .free_o(queue_free),
      .transpose_ready_o(transpose_ready),
      .idle_o(output_idle),
      .spad_wr_valid_o(spad_wr_valid_o),
      .spad_wr_ready_i(spad_wr_ready_i),
      .spad_wr_o(spad_wr_o),
      .spad_wr_done_i(spad_wr_done_i)
  );

  // Checks
  `FN_ASSERT(inflight_bound_a, inflight_q <= InflightW'(QueueDepth))
  `FN_ASSERT(lanes_in_step_a,
             (tap_valid == '0 || tap_valid == '1) && (out_valid == '0 || out_valid == '1))
  `FN_ASSERT(exp_side_aligned_a,
             func == VecSoftmax && pass == PassExp && tap_valid[0] |-> exp_side_at_tap.valid)
  `FN_ASSERT(token_rcp_in_step_a,
             rcp_valid == '0 || rcp_valid == '1 || rcp_valid == {{Tokens{1'b0}}, {Tokens{1'b1}}})

endmodule
