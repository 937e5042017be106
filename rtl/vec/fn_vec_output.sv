// Output side of the vector unit. Lane results are packed into queue entries of up to two words,
// and the quantization scales, COPY words and transpose blocks enter the same queue, one source
// per cycle. Every entry written, and every INT8 half row that waits for its partner, returns one
// reserved place to the feed.

`include "fn_assert.svh"

module fn_vec_output
  import fn_pkg::*;
  import fn_fp_pkg::*;
  import fn_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input command_t                 command_i,
    input pass_cfg_t                pass_i,
    input logic                     pass_start_i,
    input logic                     dropping_i,
    input logic                     take_i,
    input read_group_t              group_i,
    input fp16_t       [Tokens-1:0] scale_i,

    input logic                         result_valid_i,
    input fp32_t       [Lanes-1:0]      result_fp32_i,
    input fp16_t       [Lanes-1:0]      result_fp16_i,
    input logic signed [Lanes-1:0][7:0] result_int8_i,

    output logic                   release_o,
    output logic [QueueCountW-1:0] free_o,
    output logic                   transpose_ready_o,
    output logic                   idle_o,

    output logic      [1:0] spad_wr_valid_o,
    input  logic      [1:0] spad_wr_ready_i,
    output spad_req_t [1:0] spad_wr_o,
    input  logic      [1:0] spad_wr_done_i
);

  vector_ops_t ops;
  logic [RowW-1:0] count;
  pass_e pass;
  vec_func_e func;
  logic to_tokens;

  assign ops = command_i.ops;
  assign count = command_i.count;
  assign pass = pass_i.pass;
  assign func = ops.func;
  assign to_tokens = ops.imm[0];

  // Rows leaving the lanes
  logic [RowW:0] out_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_row_q <= '0;
    end else if (pass_start_i) begin
      out_row_q <= '0;
    end else begin
      out_row_q <= out_row_q + ((RowW + 1)'(result_valid_i) << 1);
    end
  end

  // Pack lane results into output entries
  logic pack_valid, pack_release;
  logic [WriteLanes-1:0] pack_words;
  tb_addr_t [WriteLanes-1:0] pack_addr;
  word_t [WriteLanes-1:0] pack_data;
  logic [127:0] int8_low_q;
  logic out_second;
  logic [127:0] int8_half;

  assign out_second = (out_row_q + 1'b1) < {1'b0, count};

  always_comb begin
    for (int token = 0; token < Tokens; token++) begin
      int8_half[token*8+:8] = result_int8_i[token];
      int8_half[64+token*8+:8] = out_second ? result_int8_i[Tokens+token] : 8'd0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i && out_row_q[1] == 1'b0) begin
      int8_low_q <= int8_half;
    end
  end

  always_comb begin
    pack_valid = 1'b0;
    pack_release = 1'b0;
    pack_words = '0;
    pack_addr = '0;
    pack_data = '0;
    if (result_valid_i && !dropping_i) begin
      case (pass_i.out)
        OutFp32: begin
          pack_valid = 1'b1;
          pack_words = {out_second, 1'b1};
          for (int token = 0; token < Tokens; token++) begin
            pack_data[0][token*32+:32] = result_fp32_i[token];
            pack_data[1][token*32+:32] = result_fp32_i[Tokens+token];
          end
          pack_addr[0] = ops.dest + tb_addr_t'(out_row_q);
          pack_addr[1] = ops.dest + tb_addr_t'(out_row_q) + 1'b1;
        end
        OutFp16: begin
          pack_valid = 1'b1;
          pack_words = 2'b01;
          for (int token = 0; token < Tokens; token++) begin
            pack_data[0][token*16+:16] = result_fp16_i[token];
            pack_data[0][128+token*16+:16] = out_second ? result_fp16_i[Tokens+token] : '0;
          end
          pack_addr[0] = ops.dest + tb_addr_t'(out_row_q >> 1);
        end
        OutInt8: begin
          pack_addr[0] = ops.dest + tb_addr_t'(out_row_q >> 2);
          if (out_row_q[1]) begin
            pack_valid   = 1'b1;
            pack_words   = 2'b01;
            pack_data[0] = {int8_half, int8_low_q};
          end else if ((out_row_q + (RowW + 1)'(2)) >= {1'b0, count}) begin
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
  logic direct_valid;
  logic [WriteLanes-1:0] direct_words;
  tb_addr_t [WriteLanes-1:0] direct_addr;
  word_t [WriteLanes-1:0] direct_data;

  always_comb begin
    direct_valid = 1'b0;
    direct_words = '0;
    direct_addr  = '0;
    direct_data  = '0;
    if (take_i && !dropping_i) begin
      if (pass == PassScale) begin
        direct_valid   = 1'b1;
        direct_words   = 2'b01;
        direct_addr[0] = ops.dest + tb_addr_t'((count + RowW'(3)) >> 2);
        for (int token = 0; token < Tokens; token++) begin
          direct_data[0][token*16+:16] = scale_i[token];
        end
      end else if (pass == PassMove && func == VecCopy) begin
        direct_valid   = 1'b1;
        direct_words   = group_i.lanes[1:0];
        direct_addr[0] = ops.dest + tb_addr_t'(group_i.desc.index);
        direct_addr[1] = ops.dest + tb_addr_t'(group_i.desc.index) + 1'b1;
        direct_data[0] = group_i.data[0];
        direct_data[1] = group_i.data[1];
      end
    end
  end

  // Transpose blocks
  logic transpose_take, transpose_busy, transpose_valid;
  logic [WriteLanes-1:0] transpose_words;
  tb_addr_t [WriteLanes-1:0] transpose_addr;
  word_t [WriteLanes-1:0] transpose_data;

  assign transpose_take = take_i && !dropping_i && pass == PassMove && func == VecTranspose;

  fn_vec_transpose u_transpose (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(dropping_i),
      .elem_i(ops.elem),
      .to_tokens_i(to_tokens),
      .count_i(count),
      .channel_words_i(command_i.channel_words),
      .dest_i(ops.dest),
      .row_offset_i(command_i.row_offset),
      .in_valid_i(transpose_take),
      .in_second_i(group_i.desc.second),
      .in_block_i(group_i.desc.index),
      .in_lanes_i(group_i.lanes),
      .in_data_i(group_i.data),
      .ready_second_o(transpose_ready_o),
      .busy_o(transpose_busy),
      .out_valid_o(transpose_valid),
      .out_words_o(transpose_words),
      .out_addr_o(transpose_addr),
      .out_data_o(transpose_data)
  );

  // Output queue
  logic queue_write, queue_empty;
  logic [WriteLanes-1:0] queue_words;
  tb_addr_t [WriteLanes-1:0] queue_addr;
  word_t [WriteLanes-1:0] queue_data;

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
    end else if (transpose_valid && !dropping_i) begin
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
      .flush_i(dropping_i),
      .in_valid_i(queue_write),
      .in_words_i(queue_words),
      .in_addr_i(queue_addr),
      .in_data_i(queue_data),
      .free_o(free_o),
      .empty_o(queue_empty),
      .spad_valid_o(spad_wr_valid_o),
      .spad_ready_i(spad_wr_ready_i),
      .spad_req_o(spad_wr_o),
      .spad_done_i(spad_wr_done_i)
  );

  assign release_o = queue_write || pack_release;
  assign idle_o = queue_empty && !transpose_busy;

  // Checks
  `FN_ASSERT(single_queue_source_a, $onehot0({pack_valid, direct_valid, transpose_valid}))
  `FN_ASSERT(no_entry_while_dropping_a, dropping_i |-> !queue_write)

endmodule
