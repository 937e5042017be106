// Codebook FIFO and the writer that copies each codebook into the lanes of its block. A beat holds
// 32 entries, which the writer puts into every lane RAM of the block as eight words over eight
// cycles. A row of codebooks fills the slot that the lookup is not using, and the slot is handed
// over when the row's last word has been written.

`include "fn_assert.svh"

module fn_vqdec_books
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_vqdec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Beats and matrix ends from the read manager
    input  logic                beat_valid_i,
    input  logic [BookPtrW-2:0] beat_position_i,
    input  logic [ NmDataW-1:0] beat_data_i,
    input  logic                book_end_i,
    input  logic [BookPtrW-2:0] book_end_position_i,
    output logic [BookPtrW-1:0] read_pointer_o,

    // Matrices and slots
    input  matrix_t [NumMatrices-1:0] matrices_i,
    input  logic    [ MatrixPtrW-1:0] matrix_write_i,
    input  logic    [            1:0] slot_ready_i,
    output logic                      slot_set_o,
    output logic                      slot_set_index_o,

    // Lane RAM writes
    output logic [    Lanes-1:0] lane_write_o,
    output logic [LaneAddrW-1:0] lane_address_o,
    output logic [LaneWordW-1:0] lane_data_o,

    output logic cb_read_o
);

  localparam int unsigned WordsPerBeat = NmDataW / LaneWordW;

  // FIFO
  logic [BookDepth-1:0] landed_q, end_mark_q;
  logic [BookPtrW-1:0] read_q;
  logic [BookPtrW-2:0] read_index;
  logic read;
  logic [NmDataW-1:0] read_data;

  assign read_index = read_q[BookPtrW-2:0];

  fn_ram_1r1w #(
      .WIDTH(NmDataW),
      .DEPTH(BookDepth)
  ) u_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (beat_valid_i),
      .write_address_i(beat_position_i),
      .write_data_i   (beat_data_i),
      .read_enable_i  (read),
      .read_address_i (read_index),
      .read_data_o    (read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
      end_mark_q <= '0;
      read_q <= '0;
    end else if (flush_i) begin
      landed_q <= '0;
      end_mark_q <= '0;
      read_q <= '0;
    end else begin
      if (read) begin
        landed_q[read_index] <= 1'b0;
        end_mark_q[read_index] <= 1'b0;
        read_q <= read_q + BookPtrW'(1);
      end
      if (beat_valid_i) landed_q[beat_position_i] <= 1'b1;
      if (book_end_i) end_mark_q[book_end_position_i] <= 1'b1;
    end
  end

  assign read_pointer_o = read_q;

  // Writer state
  logic active_q, row_first_q, slot_q, beat_end_q;
  logic [2:0] word_q, book_beat_q;
  logic [Lanes-1:0] mask_q;
  logic [MatrixPtrW-1:0] matrix_q;
  logic [2:0] lanes_log2;
  logic [Lanes-1:0] first_mask;
  logic last_word, book_done, row_done, can_start;

  assign lanes_log2 = matrices_i[matrix_q[MatrixPtrW-2:0]].lanes_log2;

  always_comb begin
    case (lanes_log2)
      3'd1: first_mask = 32'h0000_0003;
      3'd2: first_mask = 32'h0000_000F;
      3'd3: first_mask = 32'h0000_00FF;
      3'd4: first_mask = 32'h0000_FFFF;
      3'd5: first_mask = 32'hFFFF_FFFF;
      default: first_mask = 32'h0000_0001;
    endcase
  end

  assign last_word = active_q && word_q == 3'(WordsPerBeat - 1);
  assign book_done = last_word && book_beat_q == 3'd7;
  assign row_done = book_done && mask_q[Lanes-1];

  // A beat starts when its data has landed, its slot is free, and the previous beat is in its
  // last word without ending a row, so rows never overlap in the writer.
  assign can_start = landed_q[read_index] && matrix_q != matrix_write_i &&
      (!active_q || (last_word && !row_done)) &&
      (!row_first_q || (!slot_ready_i[slot_q] && !slot_set_o));
  assign read = can_start && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      row_first_q <= 1'b1;
      slot_q <= 1'b0;
      beat_end_q <= 1'b0;
      word_q <= '0;
      book_beat_q <= '0;
      mask_q <= '0;
      matrix_q <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      row_first_q <= 1'b1;
      slot_q <= 1'b0;
      beat_end_q <= 1'b0;
      word_q <= '0;
      book_beat_q <= '0;
      mask_q <= '0;
      matrix_q <= '0;
    end else begin
      if (active_q) begin
        word_q <= word_q + 3'd1;
      end
      if (last_word) begin
        active_q <= 1'b0;
        book_beat_q <= book_beat_q + 3'd1;
        if (book_done) mask_q <= mask_q << (6'd1 << lanes_log2);
        if (row_done) begin
          row_first_q <= 1'b1;
          slot_q <= !slot_q;
          if (beat_end_q) matrix_q <= matrix_q + MatrixPtrW'(1);
        end
      end
      if (read) begin
        active_q <= 1'b1;
        word_q <= '0;
        beat_end_q <= end_mark_q[read_index];
        if (row_first_q) begin
          row_first_q <= 1'b0;
          mask_q <= first_mask;
          book_beat_q <= '0;
        end
      end
    end
  end

  // Lane writes, registered, with the slot handed over after the last one
  logic [Lanes-1:0] write_q;
  logic [LaneAddrW-1:0] address_q;
  logic [LaneWordW-1:0] data_q;
  logic set_q, set_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      address_q <= '0;
      data_q <= '0;
      set_q <= 1'b0;
      set_slot_q <= 1'b0;
    end else if (flush_i) begin
      write_q <= '0;
      set_q   <= 1'b0;
    end else begin
      write_q <= active_q ? mask_q : '0;
      address_q <= {slot_q, book_beat_q, word_q};
      data_q <= read_data[word_q*LaneWordW+:LaneWordW];
      set_q <= row_done;
      set_slot_q <= slot_q;
    end
  end

  assign lane_write_o = write_q;
  assign lane_address_o = address_q;
  assign lane_data_o = data_q;

  // The slot is handed over one cycle after its last write, so the first lookup reads it after
  // the write has reached the RAM
  logic handover_q, handover_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_q <= 1'b0;
      handover_slot_q <= 1'b0;
    end else if (flush_i) begin
      handover_q <= 1'b0;
    end else begin
      handover_q <= set_q;
      handover_slot_q <= set_slot_q;
    end
  end

  assign slot_set_o = handover_q;
  assign slot_set_index_o = handover_slot_q;

  // Codebooks are counted as their last word is written
  logic cb_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_read_q <= 1'b0;
    end else begin
      cb_read_q <= book_done && !flush_i;
    end
  end

  assign cb_read_o = cb_read_q;

  // Checks
  `FN_ASSERT(landed_once_a, beat_valid_i |-> !landed_q[beat_position_i])
  `FN_ASSERT(matrix_end_ends_row_a, last_word && beat_end_q |-> row_done)
  `FN_ASSERT(write_to_free_slot_a, |write_q |-> !slot_ready_i[address_q[LaneAddrW-1]])
  `FN_ASSERT(flush_idles_writer_a, flush_i |=> !active_q && write_q == '0)
  `FN_ASSERT_KNOWN(read_known_a, read)

endmodule
