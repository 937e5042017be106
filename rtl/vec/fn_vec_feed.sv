// Read groups and lane feed of the vector unit. While a pass issues, its rows are turned in order
// into read groups of up to four words for the reader. A returned group is taken only once it has
// reserved its room in the output queue, because the lanes cannot stall, and the operand stage
// then sets each lane's operands for the function and pass.

`include "fn_assert.svh"

module fn_vec_feed
  import fn_pkg::*;
  import fn_fp_pkg::*;
  import fn_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  command_t  command_i,
    input  pass_cfg_t pass_i,
    input  logic      issue_i,
    output logic      last_group_o,
    input  logic      dropping_i,
    output logic      idle_o,

    input  logic                          release_i,
    input  logic        [QueueCountW-1:0] queue_free_i,
    input  logic                          transpose_ready_i,
    output logic                          take_o,
    output read_group_t                   group_o,

    input  fp32_t    [Tokens-1:0]               factor_i,
    input  logic     [Tokens-1:0]               token_used_i,
    output logic                                operand_valid_o,
    output operand_t [ Lanes-1:0]               operand_o,
    output logic     [ Lanes-1:0]               mask_o,
    output logic     [       1:0][PartialW-1:0] partial_o,

    output logic      [3:0] spad_rd_valid_o,
    input  logic      [3:0] spad_rd_ready_i,
    output spad_req_t [3:0] spad_rd_o,
    input  logic      [3:0] spad_rd_rsp_valid_i,
    input  spad_rsp_t [3:0] spad_rd_rsp_i
);

  localparam int unsigned ReadDepth = 8;
  localparam int unsigned DelayDepth = 128;
  localparam int unsigned DelayAddressW = $clog2(DelayDepth);
  localparam int unsigned BlockWords = 8;
  localparam int unsigned TransposeEntries = BlockWords / WriteLanes;

  vector_ops_t ops;
  logic [RowW-1:0] count, channel_words, token_words;
  tb_addr_t [Tokens-1:0] row_offset;
  pass_e pass;
  vec_func_e func;
  logic to_tokens;
  logic [8:0] head_dim;

  assign ops = command_i.ops;
  assign count = command_i.count;
  assign channel_words = command_i.channel_words;
  assign token_words = command_i.token_words;
  assign row_offset = command_i.row_offset;
  assign pass = pass_i.pass;
  assign func = ops.func;
  assign to_tokens = ops.imm[0];
  assign head_dim = ops.imm[8:0];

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
  assign two_rows = (index_q + 1'b1) < {1'b0, count};
  assign frequency = 8'((index_q[7:0] & 8'(head_dim - 1'b1)) >> 1);

  always_comb begin
    group_lanes = '0;
    group_addr  = '0;
    group_desc  = '{index: row, second: second_q, gamma: 1'b0};
    group_last  = (index_q + (RowW + 1)'(2)) >= {1'b0, count};
    case (pass)
      PassScale: group_last = 1'b1;
      PassMove: begin
        if (func == VecCopy) begin
          group_lanes = {2'b00, two_rows_words(index_q, channel_words), 1'b1};
          group_addr[0] = ops.src_a + tb_addr_t'(row);
          group_addr[1] = ops.src_a + tb_addr_t'(row) + 1'b1;
          group_last = (index_q + (RowW + 1)'(2)) >= {1'b0, channel_words};
        end else begin
          group_last = second_q && (index_q + 1'b1) >= {1'b0, token_words};
          for (int lane = 0; lane < ReadLanes; lane++) begin
            int unsigned token;
            logic [RowW+3:0] word;
            token = int'(second_q) * ReadLanes + lane;
            word  = (RowW + 4)'((RowW + 4)'(row) * (RowW + 4)'(BlockWords) + (RowW + 4)'(token));
            if (to_tokens) begin
              group_lanes[lane] = word < (RowW + 4)'(channel_words);
              group_addr[lane]  = ops.src_a + tb_addr_t'(word);
            end else begin
              group_lanes[lane] = 1'b1;
              group_addr[lane]  = ops.src_a + row_offset[token] + tb_addr_t'(row);
            end
          end
        end
      end
      default: begin
        if (pass == PassNorm) begin
          group_lanes[1:0] = {two_rows, 1'b1};
          group_addr[0] = ops.dest + tb_addr_t'(row);
          group_addr[1] = ops.dest + tb_addr_t'(row) + 1'b1;
        end else if (func == VecToFp32) begin
          group_lanes[0] = 1'b1;
          group_addr[0]  = ops.src_a + tb_addr_t'(row >> 1);
        end else begin
          group_lanes[1:0] = {two_rows, 1'b1};
          group_addr[0] = ops.src_a + tb_addr_t'(row);
          group_addr[1] = ops.src_a + tb_addr_t'(row) + 1'b1;
        end
        if (pass == PassMain) begin
          case (func)
            VecAdd, VecSwiglu: begin
              group_lanes[3:2] = {two_rows, 1'b1};
              group_addr[2] = ops.src_b + tb_addr_t'(row);
              group_addr[3] = ops.src_b + tb_addr_t'(row) + 1'b1;
            end
            VecRope: begin
              group_lanes[3:2] = 2'b11;
              group_addr[2] = ops.src_b + tb_addr_t'(frequency);
              group_addr[3] = ops.src_b + tb_addr_t'(head_dim[8:1]) + tb_addr_t'(frequency);
            end
            VecRmsNorm: begin
              group_desc.gamma = row[2:0] == '0;
              group_lanes[2] = group_desc.gamma;
              group_addr[2] = ops.src_b + tb_addr_t'(row >> 3);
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

  assign group_valid  = issue_i;
  assign last_group_o = group_valid && group_ready && group_last;

  always_comb begin
    index_d  = index_q;
    second_d = second_q;
    if (!issue_i) begin
      index_d  = '0;
      second_d = 1'b0;
    end else if (group_valid && group_ready) begin
      if (pass == PassMove && func == VecTranspose) begin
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

  assign idle_o  = read_empty && !read_valid;
  assign take_o  = read_pop;
  assign group_o = '{lanes: read_lanes, desc: read_desc, data: read_data};

  // Reserve output room, then feed the lanes or the direct paths
  logic [QueueCountW-1:0] reserved_d, reserved_q, need;
  logic lanes_pass, room;

  assign lanes_pass = pass inside {PassMain, PassReduce, PassExp, PassNorm};

  always_comb begin
    need = '0;
    if (pass == PassMove && func == VecTranspose) begin
      need = read_desc.second ? QueueCountW'(TransposeEntries) : '0;
    end else if (pass inside {PassMove, PassScale} || pass_i.out != OutNone) begin
      need = QueueCountW'(1);
    end
  end

  assign room = (reserved_q + need) <= queue_free_i &&
      !(pass == PassMove && func == VecTranspose && read_desc.second && !transpose_ready_i);
  assign read_pop = read_valid && (dropping_i || room);

  always_comb begin
    reserved_d = reserved_q;
    if (dropping_i) begin
      reserved_d = '0;
    end else begin
      if (read_pop) begin
        reserved_d = reserved_d + need;
      end
      if (release_i) begin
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

  // Operand stage
  logic operand_valid_q;
  fp32_t [Lanes-1:0] a1_q, b1_q, a2_q, b2_q, side_q;
  logic [Lanes-1:0][63:0] delay_out;
  logic [1:0][RowW:0] row_q;
  word_t gamma_q, gamma_word;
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
      operand_valid_q <= read_pop && !dropping_i && lanes_pass;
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
        row_q[half] <= lane_row;
        x = word_lane(lane_data[half], token);
        b = word_lane(lane_data[2+half], token);
        a1_q[lane]   <= x;
        b1_q[lane]   <= FpOne;
        a2_q[lane]   <= FpPosZero;
        b2_q[lane]   <= FpOne;
        side_q[lane] <= word_lane(gamma_word, int'(lane_row[2:0]));
        case (func)
          VecRmsNorm: b1_q[lane] <= (pass == PassReduce) ? x : factor_i[token];
          VecRope: begin
            a1_q[lane] <= word_lane(lane_data[0], token);
            a2_q[lane] <= word_lane(lane_data[1], token);
            b1_q[lane] <= word_lane(lane_data[half==0?2 : 3], token);
            b2_q[lane] <= word_lane(lane_data[half==0?3 : 2], token);
          end
          VecSwiglu: a2_q[lane] <= b;
          VecSoftmax: begin
            b1_q[lane] <= (pass == PassNorm) ? factor_i[token] : ops.imm;
            if (pass == PassExp) begin
              a2_q[lane] <= factor_i[token];
            end
          end
          VecAdd: a2_q[lane] <= b;
          VecQuantize: begin
            if (pass == PassReduce) begin
              a1_q[lane] <= {1'b0, x[30:0]};
            end else begin
              b1_q[lane] <= factor_i[token];
            end
          end
          VecRequant, VecScale: b1_q[lane] <= ops.imm;
          VecToFp32: a1_q[lane] <= FpPosZero;
          default: ;
        endcase
      end
    end
    if (func == VecSwiglu) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        b1_q[lane]   <= delay_out[lane][63:32];
        side_q[lane] <= delay_out[lane][31:0];
      end
    end
  end

  // Softmax masks and partial sums of the two rows, a stage behind the operands. They are
  // first used three cycles after the lanes take the operands, and a stage of their own keeps
  // the region compares off the operand registers.
  logic [Lanes-1:0] mask_q;
  logic [1:0][PartialW-1:0] partial_q;

  always_ff @(posedge clk_i) begin
    for (int half = 0; half < 2; half++) begin
      pos_calc_t position;
      logic below, in_region;
      logic [2:0] slot;
      position = signed'({{(PosCalcW - RowW - 1) {1'b0}}, row_q[half]});
      below = position < command_i.region_row;
      in_region = position < command_i.region_end;
      slot = row_q[half][2:0] - command_i.region_row[2:0];
      partial_q[half] <= below ? command_i.start_partial + row_q[half][PartialW-1:0] :
          command_i.region_partial[slot];
      for (int token = 0; token < Tokens; token++) begin
        mask_q[half*Tokens+token] <= below ? position < command_i.keep_low[token] :
            !in_region || !command_i.visible[token][slot];
      end
    end
  end

  assign mask_o = mask_q;
  assign partial_o = partial_q;

  // FP16 inputs of TOFP32, converted alongside the operand stage. Other functions convert
  // zero, and TOFP32 loads zero into a1, so the lanes take the OR of the two with no select.
  fp32_t [Lanes-1:0] converted;
  fp16_t [Lanes-1:0] convert_in;

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_convert
    assign convert_in[lane] = (func == VecToFp32) ?
        read_data[0][(lane/Tokens)*128+(lane%Tokens)*16+:16] : '0;

    fn_fp16_to_fp32 u_convert (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(read_pop && func == VecToFp32),
        .used_i(token_used_i[lane%Tokens]),
        .value_i(convert_in[lane]),
        .valid_o(),
        .result_o(converted[lane])
    );
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // SWIGLU keeps g and u in a RAM until the reciprocal is done. The read pointer runs as a
  // register of its own, a fixed distance behind the write pointer, because both drive the
  // address pins of every macro of the RAM. It reads a cycle ahead, and g and u then wait in
  // b1 and side, which SWIGLU does not use otherwise, so the lanes need no select for them.
  logic [DelayAddressW-1:0] delay_write_q, delay_read_q;
  logic [Lanes-1:0][63:0] delay_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_write_q <= '0;
      delay_read_q  <= '0 - DelayAddressW'(SwigluRcpDelay - 2);
    end else begin
      delay_write_q <= delay_write_q + 1'b1;
      delay_read_q  <= delay_read_q + 1'b1;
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
      .read_address_i(delay_read_q),
      .read_data_o(delay_out)
  );

  // Lane operands
  assign operand_valid_o = operand_valid_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      operand_o[lane] = '{
          a1: converted[lane] | a1_q[lane],
          b1: b1_q[lane],
          a2: a2_q[lane],
          b2: b2_q[lane],
          side: side_q[lane]
      };
    end
  end

  // Checks
  `FN_ASSERT(converted_alone_a, operand_valid_q && func != VecToFp32 |-> converted == '0)
  `FN_ASSERT(delay_distance_a, delay_write_q - delay_read_q == DelayAddressW'(SwigluRcpDelay - 2))
  `FN_ASSERT(reserve_bound_a, reserved_q <= queue_free_i)
  `FN_ASSERT(take_only_valid_a, read_pop |-> read_valid)

endmodule
