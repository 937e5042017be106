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
    output spad_req_t [1:0] spad_wr_o
);

  localparam int unsigned ReadDepth = 8;
  localparam int unsigned QueueDepth = 128;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned DelayDepth = 128;
  localparam int unsigned DelayAddressW = $clog2(DelayDepth);
  localparam int unsigned PosCalcW = PosW + 2;
  localparam int unsigned QuietCycles = FP32_ADD_LATENCY + FormatLatency + 2;
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);
  localparam int unsigned InflightW = 8;
  localparam int unsigned BlockWords = 8;
  localparam int unsigned TransposeEntries = BlockWords / WriteLanes;

  typedef logic signed [PosCalcW-1:0] pos_calc_t;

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
  logic to_tokens;
  logic [8:0] head_dim;

  assign func = ops_q.func;
  assign to_tokens = ops_q.imm[0];
  assign head_dim = ops_q.imm[8:0];

  // Setup: word counts, window and token row offsets
  step_t step;
  logic [3:0] cap_log2;
  pos_calc_t floor_q, position_q, span_q, window_start_q;
  pos_calc_t [Tokens-1:0] raw_low_q, low_q, high_q, low_rel_q, high_rel_q;
  tb_addr_t [Tokens-1:0] row_offset_q;

  assign step = step_i[ctx_q];
  assign cap_log2 = ctx_cfg_i[ctx_q].kv_cap_log2;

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
        position_q <= PosCalcW'(step.position);
        span_q <= PosCalcW'(KvSpareSlots + 1) - (pos_calc_t'(1) <<< cap_log2);
      end
      StateOffsets: begin
        for (int token = 0; token < Tokens; token++) begin
          raw_low_q[token] <= position_q + span_q + pos_calc_t'(token);
          high_q[token] <= position_q + pos_calc_t'(token);
          row_offset_q[token] <= tb_addr_t'(token_words_q * RowW'(token));
        end
      end
      StateWindow: begin
        for (int token = 0; token < Tokens; token++) begin
          low_q[token] <= (raw_low_q[token] > floor_q) ? raw_low_q[token] : floor_q;
        end
        window_start_q <= (raw_low_q[0] > floor_q) ? raw_low_q[0] : floor_q;
      end
      StateRelative: begin
        for (int token = 0; token < Tokens; token++) begin
          low_rel_q[token]  <= low_q[token] - window_start_q;
          high_rel_q[token] <= high_q[token] - window_start_q;
        end
      end
      default: ;
    endcase
  end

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

  // Read groups
  logic group_valid, group_ready, group_last;
  logic [ReadLanes-1:0] group_lanes;
  tb_addr_t [ReadLanes-1:0] group_addr;
  desc_t group_desc;
  logic [RowW:0] index_d, index_q;
  logic second_d, second_q;
  logic [RowW-1:0] row;
  logic two_rows;
  logic [7:0] frequency;

  assign row = index_q[RowW-1:0];
  assign two_rows = (index_q + 1'b1) < {1'b0, count_q};
  assign frequency = 8'((index_q[7:0] & 8'(head_dim - 1'b1)) >> 1);

  always_comb begin
    group_lanes = '0;
    group_addr  = '0;
    group_desc  = '{index: row, second: second_q, gamma: 1'b0};
    group_last  = (index_q + (RowW + 1)'(2)) >= {1'b0, count_q};
    case (pass_q)
      PassScale: group_last = 1'b1;
      PassMove: begin
        if (func == VecCopy) begin
          group_lanes = {2'b00, two_rows_words(index_q, channel_words_q), 1'b1};
          group_addr[0] = ops_q.src_a + tb_addr_t'(row);
          group_addr[1] = ops_q.src_a + tb_addr_t'(row) + 1'b1;
          group_last = (index_q + (RowW + 1)'(2)) >= {1'b0, channel_words_q};
        end else begin
          group_last = second_q && (index_q + 1'b1) >= {1'b0, token_words_q};
          for (int lane = 0; lane < ReadLanes; lane++) begin
            int unsigned token;
            logic [RowW+3:0] word;
            token = int'(second_q) * ReadLanes + lane;
            word  = (RowW + 4)'((RowW + 4)'(row) * (RowW + 4)'(BlockWords) + (RowW + 4)'(token));
            if (to_tokens) begin
              group_lanes[lane] = word < (RowW + 4)'(channel_words_q);
              group_addr[lane]  = ops_q.src_a + tb_addr_t'(word);
            end else begin
              group_lanes[lane] = 1'b1;
              group_addr[lane]  = ops_q.src_a + row_offset_q[token] + tb_addr_t'(row);
            end
          end
        end
      end
      default: begin
        if (pass_q == PassNorm) begin
          group_lanes[1:0] = {two_rows, 1'b1};
          group_addr[0] = ops_q.dest + tb_addr_t'(row);
          group_addr[1] = ops_q.dest + tb_addr_t'(row) + 1'b1;
        end else if (func == VecToFp32) begin
          group_lanes[0] = 1'b1;
          group_addr[0]  = ops_q.src_a + tb_addr_t'(row >> 1);
        end else begin
          group_lanes[1:0] = {two_rows, 1'b1};
          group_addr[0] = ops_q.src_a + tb_addr_t'(row);
          group_addr[1] = ops_q.src_a + tb_addr_t'(row) + 1'b1;
        end
        if (pass_q == PassMain) begin
          case (func)
            VecAdd, VecSwiglu: begin
              group_lanes[3:2] = {two_rows, 1'b1};
              group_addr[2] = ops_q.src_b + tb_addr_t'(row);
              group_addr[3] = ops_q.src_b + tb_addr_t'(row) + 1'b1;
            end
            VecRope: begin
              group_lanes[3:2] = 2'b11;
              group_addr[2] = ops_q.src_b + tb_addr_t'(frequency);
              group_addr[3] = ops_q.src_b + tb_addr_t'(head_dim[8:1]) + tb_addr_t'(frequency);
            end
            VecRmsNorm: begin
              group_desc.gamma = row[2:0] == '0;
              group_lanes[2] = group_desc.gamma;
              group_addr[2] = ops_q.src_b + tb_addr_t'(row >> 3);
            end
            default: ;
          endcase
        end
      end
    endcase
  end

  function automatic logic two_rows_words(logic [RowW:0] index, logic [RowW-1:0] words);
    return (index + 1'b1) < {1'b0, words};
  endfunction

  assign group_valid = state_q == StateIssue;

  always_comb begin
    index_d  = index_q;
    second_d = second_q;
    if (state_q != StateIssue) begin
      index_d  = '0;
      second_d = 1'b0;
    end else if (group_valid && group_ready) begin
      if (pass_q == PassMove && func == VecTranspose) begin
        second_d = !second_q;
        index_d  = index_q + (RowW + 1)'(second_q);
      end else begin
        index_d = index_q + (RowW + 1)'(2);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q  <= '0;
      second_q <= 1'b0;
    end else begin
      index_q  <= index_d;
      second_q <= second_d;
    end
  end

  logic read_valid, read_pop, read_empty;
  logic [ReadLanes-1:0] read_lanes;
  desc_t read_desc;
  word_t [ReadLanes-1:0] read_data;

  fn_vec_reader #(
      .DESC_W($bits(desc_t)),
      .DEPTH (ReadDepth)
  ) u_reader (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .group_valid_i(group_valid),
      .group_ready_o(group_ready),
      .group_lanes_i(group_lanes),
      .group_addr_i(group_addr),
      .group_desc_i(group_desc),
      .out_valid_o(read_valid),
      .out_ready_i(read_pop),
      .out_lanes_o(read_lanes),
      .out_desc_o(read_desc),
      .out_data_o(read_data),
      .empty_o(read_empty),
      .spad_valid_o(spad_rd_valid_o),
      .spad_ready_i(spad_rd_ready_i),
      .spad_req_o(spad_rd_o),
      .spad_rsp_valid_i(spad_rd_rsp_valid_i),
      .spad_rsp_i(spad_rd_rsp_i)
  );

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

  // Consumer: reserve output room, then feed the lanes or the direct paths
  logic dropping;
  logic [QueueCountW-1:0] queue_free, reserved_d, reserved_q, need;
  logic transpose_ready, transpose_busy, transpose_take;
  logic lanes_pass, room, direct_valid, pack_valid, pack_release, queue_write;
  logic [WriteLanes-1:0] direct_words, pack_words, transpose_words, queue_words;
  tb_addr_t [WriteLanes-1:0] direct_addr, pack_addr, transpose_addr, queue_addr;
  word_t [WriteLanes-1:0] direct_data, pack_data, transpose_data, queue_data;
  logic transpose_valid;

  assign lanes_pass = pass_q inside {PassMain, PassReduce, PassExp, PassNorm};

  always_comb begin
    need = '0;
    if (pass_q == PassMove && func == VecTranspose) begin
      need = read_desc.second ? QueueCountW'(TransposeEntries) : '0;
    end else if (pass_q inside {PassMove, PassScale} || out_kind != OutNone) begin
      need = QueueCountW'(1);
    end
  end

  assign room = (reserved_q + need) <= queue_free &&
      !(pass_q == PassMove && func == VecTranspose && read_desc.second && !transpose_ready);
  assign read_pop = read_valid && (dropping || room);

  // Operand stage
  logic operand_valid_q;
  fp32_t [Lanes-1:0] a1_q, b1_q, a2_q, b2_q, side_q;
  logic [Lanes-1:0] mask_q;
  word_t gamma_q, gamma_word;
  fp32_t [Tokens-1:0] factor;
  fp16_t [Tokens-1:0] token_scale;

  word_t [ReadLanes-1:0] lane_data;

  always_comb begin
    for (int lane = 0; lane < ReadLanes; lane++) begin
      lane_data[lane] = read_lanes[lane] ? read_data[lane] : '0;
    end
  end

  assign gamma_word = read_desc.gamma ? read_data[2] : gamma_q;

  always_ff @(posedge clk_i) begin
    if (read_pop && read_desc.gamma) begin
      gamma_q <= read_data[2];
    end
  end

  function automatic fp32_t word_lane(word_t word, int unsigned token);
    return word[token*32+:32];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= read_pop && !dropping && lanes_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pop) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        int unsigned half, token;
        logic [RowW:0] lane_row;
        fp32_t x, b;
        half = lane / Tokens;
        token = lane % Tokens;
        lane_row = {1'b0, read_desc.index} + (RowW + 1)'(half);
        x = word_lane(lane_data[half], token);
        b = word_lane(lane_data[2+half], token);
        a1_q[lane] <= x;
        b1_q[lane] <= FpOne;
        a2_q[lane] <= FpPosZero;
        b2_q[lane] <= FpOne;
        side_q[lane] <= word_lane(gamma_word, int'(lane_row[2:0]));
        mask_q[lane] <= !(signed'({{(PosCalcW - RowW - 1) {1'b0}}, lane_row}) >= low_rel_q[token] &&
                          signed'({{(PosCalcW - RowW - 1) {1'b0}}, lane_row}) <= high_rel_q[token]);
        case (func)
          VecRmsNorm: b1_q[lane] <= (pass_q == PassReduce) ? x : factor[token];
          VecRope: begin
            a1_q[lane] <= word_lane(lane_data[0], token);
            a2_q[lane] <= word_lane(lane_data[1], token);
            b1_q[lane] <= word_lane(lane_data[half==0?2 : 3], token);
            b2_q[lane] <= word_lane(lane_data[half==0?3 : 2], token);
          end
          VecSwiglu: begin
            b1_q[lane] <= FpNegOne;
            a2_q[lane] <= b;
          end
          VecSoftmax: begin
            b1_q[lane] <= (pass_q == PassNorm) ? factor[token] : ops_q.imm;
            if (pass_q == PassExp) begin
              a2_q[lane] <= factor[token];
            end
          end
          VecAdd: a2_q[lane] <= b;
          VecQuantize: begin
            if (pass_q == PassReduce) begin
              a1_q[lane] <= {1'b0, x[30:0]};
            end else begin
              b1_q[lane] <= factor[token];
            end
          end
          VecRequant, VecScale: b1_q[lane] <= ops_q.imm;
          default: ;
        endcase
      end
    end
  end

  // FP16 inputs of TOFP32, converted alongside the operand stage
  fp32_t [Lanes-1:0] converted;

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_convert
    fn_fp16_to_fp32 u_convert (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(read_pop && func == VecToFp32),
        .value_i(read_data[0][(lane/Tokens)*128+(lane%Tokens)*16+:16]),
        .valid_o(),
        .result_o(converted[lane])
    );
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // The converted operand is selected by a registered flag, so the function decode stays off the
  // first multiplier's operand. The function is fixed long before the first operand arrives.
  logic use_converted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_converted_q <= 1'b0;
    end else begin
      use_converted_q <= func == VecToFp32;
    end
  end

  // SWIGLU keeps g and u in a RAM until the reciprocal is done
  logic [DelayAddressW-1:0] delay_write_q;
  logic [Lanes-1:0][63:0] delay_in, delay_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_write_q <= '0;
    end else begin
      delay_write_q <= delay_write_q + 1'b1;
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      delay_in[lane] = {a1_q[lane], a2_q[lane]};
    end
  end

  fn_ram_1r1w #(
      .WIDTH(Lanes * 64),
      .DEPTH(DelayDepth)
  ) u_delay_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_enable_i(1'b1),
      .write_address_i(delay_write_q),
      .write_data_i(delay_in),
      .read_enable_i(1'b1),
      .read_address_i(delay_write_q - DelayAddressW'(SwigluRcpDelay - 1)),
      .read_data_o(delay_out)
  );

  // Lanes
  lane_cfg_t [1:0] lane_cfg;
  logic [Lanes-1:0] rcp_valid, tap_valid, out_valid;
  fp32_t [Lanes-1:0] rcp_out, tap_out, out_fp32;
  fp16_t [Lanes-1:0] out_fp16;
  logic signed [Lanes-1:0][7:0] out_int8;
  logic token_rcp_valid;
  fp32_t [Tokens-1:0] token_rcp_value;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      lane_cfg[half] = '{
          tap: TapMulA,
          add_uses_mul_b: 1'b0,
          add_subtract: 1'b0,
          mul_d_after_rcp: 1'b0
      };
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
        VecSwiglu: begin
          lane_cfg[half].tap = TapMulE;
          lane_cfg[half].mul_d_after_rcp = 1'b1;
        end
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

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned Half = lane / Tokens;
    localparam int unsigned Token = lane % Tokens;

    fn_vec_lane u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .cfg_i(lane_cfg[Half]),
        .valid_i(operand_valid_q),
        .a1_i(use_converted_q ? converted[lane] : a1_q[lane]),
        .b1_i(b1_q[lane]),
        .a2_i(a2_q[lane]),
        .b2_i(b2_q[lane]),
        .side_i(side_q[lane]),
        .mask_i(mask_q[lane] && func == VecSoftmax),
        .late_g_i(delay_out[lane][63:32]),
        .late_u_i(delay_out[lane][31:0]),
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

  assign lanes_active = operand_valid_q || inflight_q != '0 || tap_valid[0] || out_valid[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      quiet_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(operand_valid_q) - InflightW'(tap_valid[0]);
      if (lanes_active || read_pop) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietW'(QuietCycles)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // Reductions
  logic pass_start;
  logic [RowW:0] result_row_q, out_row_q;
  logic result_second;
  logic [Lanes-1:0] mask_at_tap, max_valid;
  logic acc_valid;
  logic [PartialW-1:0] acc_index;
  logic token_busy, token_start;

  assign result_second = (result_row_q + 1'b1) < {1'b0, count_q};

  fn_vec_delay #(
      .WIDTH(Lanes),
      .DEPTH(FP32_MUL_LATENCY)
  ) u_mask_delay (
      .clk_i (clk_i),
      .data_i(mask_q),
      .data_o(mask_at_tap)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_row_q <= '0;
      out_row_q <= '0;
    end else if (pass_start) begin
      result_row_q <= '0;
      out_row_q <= '0;
    end else begin
      result_row_q <= result_row_q + ((RowW + 1)'(tap_valid[0]) << 1);
      out_row_q <= out_row_q + ((RowW + 1)'(out_valid[0]) << 1);
    end
  end

  assign acc_valid = tap_valid[0] && !dropping &&
      ((func == VecRmsNorm && pass_q == PassReduce) || (func == VecSoftmax && pass_q == PassExp));
  assign acc_index = (func == VecSoftmax) ? PartialW'(window_start_q) + PartialW'(result_row_q) :
                                             PartialW'(result_row_q);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      max_valid[lane] = tap_valid[0] && !dropping && pass_q == PassReduce &&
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
      .acc_value_i(tap_out),
      .max_valid_i(max_valid),
      .max_value_i(tap_out),
      .start_i(token_start),
      .finish_i(finish_kind),
      .count_i(count_q),
      .epsilon_i(ops_q.imm),
      .busy_o(token_busy),
      .rcp_valid_o(token_rcp_valid),
      .rcp_value_o(token_rcp_value),
      .rcp_valid_i(rcp_valid[0]),
      .rcp_value_i(rcp_out[Tokens-1:0]),
      .factor_o(factor),
      .scale_o(token_scale)
  );

  // Pack lane results into output entries
  logic [127:0] int8_low_q;
  logic out_second;
  logic [127:0] int8_half;

  assign out_second = (out_row_q + 1'b1) < {1'b0, count_q};

  always_comb begin
    for (int token = 0; token < Tokens; token++) begin
      int8_half[token*8+:8] = out_int8[token];
      int8_half[64+token*8+:8] = out_second ? out_int8[Tokens+token] : 8'd0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid[0] && out_row_q[1] == 1'b0) begin
      int8_low_q <= int8_half;
    end
  end

  always_comb begin
    pack_valid = 1'b0;
    pack_release = 1'b0;
    pack_words = '0;
    pack_addr = '0;
    pack_data = '0;
    if (out_valid[0] && !dropping) begin
      case (out_kind)
        OutFp32: begin
          pack_valid = 1'b1;
          pack_words = {out_second, 1'b1};
          for (int token = 0; token < Tokens; token++) begin
            pack_data[0][token*32+:32] = out_fp32[token];
            pack_data[1][token*32+:32] = out_fp32[Tokens+token];
          end
          pack_addr[0] = ops_q.dest + tb_addr_t'(out_row_q);
          pack_addr[1] = ops_q.dest + tb_addr_t'(out_row_q) + 1'b1;
        end
        OutFp16: begin
          pack_valid = 1'b1;
          pack_words = 2'b01;
          for (int token = 0; token < Tokens; token++) begin
            pack_data[0][token*16+:16] = out_fp16[token];
            pack_data[0][128+token*16+:16] = out_second ? out_fp16[Tokens+token] : '0;
          end
          pack_addr[0] = ops_q.dest + tb_addr_t'(out_row_q >> 1);
        end
        OutInt8: begin
          pack_addr[0] = ops_q.dest + tb_addr_t'(out_row_q >> 2);
          if (out_row_q[1]) begin
            pack_valid   = 1'b1;
            pack_words   = 2'b01;
            pack_data[0] = {int8_half, int8_low_q};
          end else if ((out_row_q + (RowW + 1)'(2)) >= {1'b0, count_q}) begin
            pack_valid   = 1'b1;
            pack_words   = 2'b01;
            pack_data[0] = {128'd0, int8_half};
          end else begin
            pack_release = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Direct entries: the quantization scales and COPY
  always_comb begin
    direct_valid = 1'b0;
    direct_words = '0;
    direct_addr  = '0;
    direct_data  = '0;
    if (read_pop && !dropping) begin
      if (pass_q == PassScale) begin
        direct_valid   = 1'b1;
        direct_words   = 2'b01;
        direct_addr[0] = ops_q.dest + tb_addr_t'((count_q + RowW'(3)) >> 2);
        for (int token = 0; token < Tokens; token++) begin
          direct_data[0][token*16+:16] = token_scale[token];
        end
      end else if (pass_q == PassMove && func == VecCopy) begin
        direct_valid   = 1'b1;
        direct_words   = read_lanes[1:0];
        direct_addr[0] = ops_q.dest + tb_addr_t'(read_desc.index);
        direct_addr[1] = ops_q.dest + tb_addr_t'(read_desc.index) + 1'b1;
        direct_data[0] = read_data[0];
        direct_data[1] = read_data[1];
      end
    end
  end

  assign transpose_take = read_pop && !dropping && pass_q == PassMove && func == VecTranspose;

  fn_vec_transpose u_transpose (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(dropping),
      .elem_i(ops_q.elem),
      .to_tokens_i(to_tokens),
      .count_i(count_q),
      .channel_words_i(channel_words_q),
      .dest_i(ops_q.dest),
      .row_offset_i(row_offset_q),
      .in_valid_i(transpose_take),
      .in_second_i(read_desc.second),
      .in_block_i(read_desc.index),
      .in_lanes_i(read_lanes),
      .in_data_i(read_data),
      .ready_second_o(transpose_ready),
      .busy_o(transpose_busy),
      .out_valid_o(transpose_valid),
      .out_words_o(transpose_words),
      .out_addr_o(transpose_addr),
      .out_data_o(transpose_data)
  );

  // Output queue
  logic queue_empty;

  always_comb begin
    queue_write = 1'b0;
    queue_words = '0;
    queue_addr  = '0;
    queue_data  = '0;
    if (pack_valid) begin
      queue_write = 1'b1;
      queue_words = pack_words;
      queue_addr  = pack_addr;
      queue_data  = pack_data;
    end else if (direct_valid) begin
      queue_write = 1'b1;
      queue_words = direct_words;
      queue_addr  = direct_addr;
      queue_data  = direct_data;
    end else if (transpose_valid && !dropping) begin
      queue_write = 1'b1;
      queue_words = transpose_words;
      queue_addr  = transpose_addr;
      queue_data  = transpose_data;
    end
  end

  fn_vec_writer #(
      .DEPTH(QueueDepth)
  ) u_writer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(dropping),
      .in_valid_i(queue_write),
      .in_words_i(queue_words),
      .in_addr_i(queue_addr),
      .in_data_i(queue_data),
      .free_o(queue_free),
      .empty_o(queue_empty),
      .spad_valid_o(spad_wr_valid_o),
      .spad_ready_i(spad_wr_ready_i),
      .spad_req_o(spad_wr_o)
  );

  always_comb begin
    reserved_d = reserved_q;
    if (dropping) begin
      reserved_d = '0;
    end else begin
      if (read_pop) begin
        reserved_d = reserved_d + need;
      end
      if (queue_write || pack_release) begin
        reserved_d = reserved_d - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_d;
    end
  end

  // Command sequence
  logic abort_hit, settled;

  assign abort_hit = !(state_q inside {StateIdle, StateAbort}) &&
      (abort_i[ctx_q] || epoch_i[ctx_q] != epoch_q);
  assign dropping = state_q == StateAbort;
  assign settled = read_empty && !read_valid && !lanes_active && quiet_q == QuietW'(QuietCycles) &&
      queue_empty && !transpose_busy && !token_busy;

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
        if (group_valid && group_ready && group_last) begin
          state_d = StateDrain;
        end
      end
      StateDrain: begin
        if (settled) begin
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
        if (!token_busy) begin
          state_d = StateIssue;
          pass_d = following_pass;
          pass_start = 1'b1;
        end
      end
      StateComplete: state_d = StateIdle;
      StateAbort: begin
        if (settled) begin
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
  `FN_ASSERT(converted_select_settled_a, operand_valid_q |-> use_converted_q == (func == VecToFp32))
  `FN_ASSERT(reserve_bound_a, reserved_q <= queue_free)
  `FN_ASSERT(inflight_bound_a, inflight_q <= InflightW'(QueueDepth))
  `FN_ASSERT(single_queue_source_a, $onehot0({pack_valid, direct_valid, transpose_valid}))
  `FN_ASSERT(cpl_not_in_reset_a, cpl_valid_o |-> busy_o != '0)
  `FN_ASSERT(lanes_in_step_a,
             (tap_valid == '0 || tap_valid == '1) && (out_valid == '0 || out_valid == '1))
  `FN_ASSERT(token_rcp_in_step_a,
             rcp_valid == '0 || rcp_valid == '1 || rcp_valid == {{Tokens{1'b0}}, {Tokens{1'b1}}})

endmodule
