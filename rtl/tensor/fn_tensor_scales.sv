// Group scale queue: words go in one to four at a time, a whole group of eight comes out

`include "fn_assert.svh"

module fn_tensor_scales
  import fn_pkg::*;
  import fn_fp_pkg::*;
  import fn_tensor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        stream_write_i,
    input word_t [WeightReadLanes-1:0] stream_words_i,
    input logic                        table_write_i,
    input word_t                       table_word_i,
    input logic                        pop_i,
    input logic                        clear_i,

    output logic  [ScaleCountW-1:0] filled_o,
    output logic                    head_complete_o,
    output fp16_t [WeightLanes-1:0] head_o
);

  localparam int unsigned IndexW = $clog2(ScaleQueueWords);

  word_t words_q[ScaleQueueWords];
  logic [IndexW-1:0] write_index_d, write_index_q;
  logic read_entry_d, read_entry_q;
  logic [ScaleCountW-1:0] filled_d, filled_q;

  // Pointers
  always_comb begin
    write_index_d = write_index_q;
    read_entry_d = read_entry_q;
    filled_d = filled_q;
    if (stream_write_i) begin
      write_index_d = write_index_q + IndexW'(WeightReadLanes);
      filled_d = filled_d + ScaleCountW'(WeightReadLanes);
    end else if (table_write_i) begin
      write_index_d = write_index_q + 1'b1;
      filled_d = filled_d + 1'b1;
    end
    if (pop_i) begin
      read_entry_d = !read_entry_q;
      filled_d = filled_d - ScaleCountW'(ScaleWords);
    end
    if (clear_i) begin
      write_index_d = '0;
      read_entry_d = 1'b0;
      filled_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
      read_entry_q <= 1'b0;
      filled_q <= '0;
    end else begin
      write_index_q <= write_index_d;
      read_entry_q <= read_entry_d;
      filled_q <= filled_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (stream_write_i) begin
      for (int word = 0; word < WeightReadLanes; word++) begin
        words_q[write_index_q+IndexW'(word)] <= stream_words_i[word];
      end
    end else if (table_write_i) begin
      words_q[write_index_q] <= table_word_i;
    end
  end

  always_comb begin
    for (int channel = 0; channel < WeightLanes; channel++) begin
      head_o[channel] = words_q[{
        read_entry_q, 3'(channel/ScalesPerWord)
      }][(channel%ScalesPerWord)*FP16_WIDTH+:FP16_WIDTH];
    end
  end

  assign filled_o = filled_q;
  assign head_complete_o = filled_q >= ScaleCountW'(ScaleWords);

  // Checks
  `FN_ASSERT(one_writer_a, !(stream_write_i && table_write_i))
  `FN_ASSERT(stream_aligned_a, stream_write_i |-> write_index_q[1:0] == '0)
  `FN_ASSERT(no_overflow_a,
             stream_write_i |-> filled_q <= ScaleCountW'(ScaleQueueWords - WeightReadLanes))
  `FN_ASSERT(table_no_overflow_a, table_write_i |-> filled_q < ScaleCountW'(ScaleQueueWords))
  `FN_ASSERT(pop_complete_a, pop_i && !clear_i |-> head_complete_o)

endmodule
