// Transpose of 8-word blocks between token rows and channel rows, for INT8, FP16 and FP32.
// A block is one word of each of the eight token rows, or the eight channel words that hold
// the same channels, so both directions are a fixed permutation of 2,048 bits. Two read groups
// fill the block and the permuted words leave as four entries of two words.

`include "fn_assert.svh"

module fn_vec_transpose
  import fn_pkg::*;
  import fn_vec_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  elem_type_e                  elem_i,
    input  logic                        to_tokens_i,
    input  logic       [      RowW-1:0] count_i,
    input  logic       [      RowW-1:0] channel_words_i,
    input  tb_addr_t                    dest_i,
    input  tb_addr_t   [    Tokens-1:0] row_offset_i,
    input  logic                        in_valid_i,
    input  logic                        in_second_i,
    input  logic       [      RowW-1:0] in_block_i,
    input  logic       [ ReadLanes-1:0] in_lanes_i,
    input  word_t      [ ReadLanes-1:0] in_data_i,
    output logic                        ready_second_o,
    output logic                        busy_o,
    output logic                        out_valid_o,
    output logic       [WriteLanes-1:0] out_words_o,
    output tb_addr_t   [WriteLanes-1:0] out_addr_o,
    output word_t      [WriteLanes-1:0] out_data_o
);

  localparam int unsigned BlockWords = 8;
  localparam int unsigned Entries = BlockWords / WriteLanes;

  word_t [ReadLanes-1:0] first_q;
  word_t [BlockWords-1:0] block_in, block_out, result_q;
  logic [RowW-1:0] block_q;
  logic [1:0] entry_q;
  logic emitting_q;

  // Half a block waits for the other half
  always_ff @(posedge clk_i) begin
    if (in_valid_i && !in_second_i) begin
      for (int lane = 0; lane < ReadLanes; lane++) begin
        first_q[lane] <= in_lanes_i[lane] ? in_data_i[lane] : '0;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < ReadLanes; lane++) begin
      block_in[lane] = first_q[lane];
      block_in[ReadLanes+lane] = in_lanes_i[lane] ? in_data_i[lane] : '0;
    end
  end

  // Permutation with channels at or past the count set to zero
  always_comb begin
    int unsigned per_word, size;
    logic [RowW+5:0] channel;
    block_out = '0;
    channel   = '0;
    case (elem_i)
      ElemInt8: size = 8;
      ElemFp16: size = 16;
      default:  size = 32;
    endcase
    per_word = 256 / size;
    for (int token = 0; token < Tokens; token++) begin
      for (int local_channel = 0; local_channel < 32; local_channel++) begin
        if (local_channel < per_word) begin
          channel = (RowW + 6)'(in_block_i) * (RowW + 6)'(per_word) + (RowW + 6)'(local_channel);
          if (channel < (RowW + 6)'(count_i)) begin
            case (elem_i)
              ElemInt8: begin
                if (to_tokens_i) begin
                  block_out[token][local_channel*8+:8] = block_in[local_channel/4][(local_channel%4)*64+token*8+:8];
                end else begin
                  block_out[local_channel/4][(local_channel%4)*64+token*8+:8] = block_in[token][local_channel*8+:8];
                end
              end
              ElemFp16: begin
                if (to_tokens_i) begin
                  block_out[token][local_channel*16+:16] = block_in[local_channel/2][(local_channel%2)*128+token*16+:16];
                end else begin
                  block_out[local_channel/2][(local_channel%2)*128+token*16+:16] = block_in[token][local_channel*16+:16];
                end
              end
              default: begin
                if (to_tokens_i) begin
                  block_out[token][local_channel*32+:32] = block_in[local_channel][token*32+:32];
                end else begin
                  block_out[local_channel][token*32+:32] = block_in[token][local_channel*32+:32];
                end
              end
            endcase
          end
        end
      end
    end
  end

  // Emission, four entries per block
  logic take;
  assign ready_second_o = !emitting_q || entry_q == 2'(Entries - 1);
  assign take = in_valid_i && in_second_i && ready_second_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitting_q <= 1'b0;
      entry_q <= '0;
    end else if (flush_i) begin
      emitting_q <= 1'b0;
      entry_q <= '0;
    end else if (take) begin
      emitting_q <= 1'b1;
      entry_q <= '0;
    end else if (emitting_q) begin
      entry_q <= entry_q + 1'b1;
      if (entry_q == 2'(Entries - 1)) begin
        emitting_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      result_q <= block_out;
      block_q  <= in_block_i;
    end
  end

  always_comb begin
    out_valid_o = emitting_q;
    for (int lane = 0; lane < WriteLanes; lane++) begin
      int unsigned word;
      word = int'(entry_q) * WriteLanes + lane;
      out_data_o[lane] = result_q[word];
      if (to_tokens_i) begin
        out_addr_o[lane]  = dest_i + row_offset_i[word] + tb_addr_t'(block_q);
        out_words_o[lane] = 1'b1;
      end else begin
        out_addr_o[lane] = dest_i + tb_addr_t'(block_q * BlockWords) + tb_addr_t'(word);
        out_words_o[lane] = ((RowW + 3)'(block_q) * (RowW + 3)'(BlockWords) + (RowW + 3)'(word)) <
            (RowW + 3)'(channel_words_i);
      end
    end
  end

  assign busy_o = emitting_q;

  `FN_ASSERT(second_needs_first_a, take |-> !in_lanes_i[0] || in_valid_i)

endmodule
