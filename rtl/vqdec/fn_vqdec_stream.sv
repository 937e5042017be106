// Index FIFO, lane RAMs and lookup of the draft weight stream. The lookup takes half an index beat
// (32 indices, one per lane) per input channel, reads each lane's codebook RAM in the slot of the
// current row, picks the entry a cycle later and queues 128 weights for the tensor engine. A slot
// is released at the last channel of its row, and the matrix is retired at its last beat.

`include "fn_assert.svh"

module fn_vqdec_stream
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_vqdec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Matrices of accepted DLOAD commands
    input  logic                      matrix_valid_i,
    input  matrix_t                   matrix_i,
    output logic                      matrix_room_o,
    output matrix_t [NumMatrices-1:0] matrices_o,
    output logic    [ MatrixPtrW-1:0] matrix_write_o,

    // Index beats
    input  logic                 index_valid_i,
    input  logic [IndexPtrW-2:0] index_position_i,
    input  logic [  NmDataW-1:0] index_data_i,
    output logic [IndexPtrW-1:0] index_read_o,

    // Slots and lane RAM writes from the codebook writer
    input  logic                 slot_set_i,
    input  logic                 slot_set_index_i,
    output logic [          1:0] slot_ready_o,
    input  logic [    Lanes-1:0] lane_write_i,
    input  logic [LaneAddrW-1:0] lane_address_i,
    input  logic [LaneWordW-1:0] lane_data_i,

    // Weights to the tensor engine
    output logic              draft_valid_o,
    input  logic              draft_ready_i,
    output draft_beat_t       draft_o,
    output logic        [7:0] weights_o,
    output logic              busy_o
);

  localparam int unsigned BeatQueueDepth = 4;
  localparam int unsigned OutQueueDepth = 4;

  // Matrices, retired by the lookup
  matrix_t [NumMatrices-1:0] matrices_q;
  logic [MatrixPtrW-1:0] write_q, retire_q;
  logic retire;

  assign matrix_room_o = (write_q - retire_q) != MatrixPtrW'(NumMatrices);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrices_q <= '0;
      write_q <= '0;
      retire_q <= '0;
    end else if (flush_i) begin
      write_q  <= '0;
      retire_q <= '0;
    end else begin
      if (matrix_valid_i) begin
        matrices_q[write_q[MatrixPtrW-2:0]] <= matrix_i;
        write_q <= write_q + MatrixPtrW'(1);
      end
      if (retire) retire_q <= retire_q + MatrixPtrW'(1);
    end
  end

  assign matrices_o = matrices_q;
  assign matrix_write_o = write_q;

  // Index FIFO
  logic [IndexDepth-1:0] landed_q;
  logic [ IndexPtrW-1:0] read_q;
  logic [ IndexPtrW-2:0] read_index;
  logic read, read_valid_q;
  logic [NmDataW-1:0] read_data;
  logic beats_valid, beats_pop;
  logic [NmDataW-1:0] beats_head;
  logic [$clog2(BeatQueueDepth+1)-1:0] beats_count;

  assign read_index = read_q[IndexPtrW-2:0];
  assign read = landed_q[read_index] && !flush_i &&
      32'(beats_count) + 32'(read_valid_q) < BeatQueueDepth;

  fn_ram_1r1w #(
      .WIDTH(NmDataW),
      .DEPTH(IndexDepth)
  ) u_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (index_valid_i),
      .write_address_i(index_position_i),
      .write_data_i   (index_data_i),
      .read_enable_i  (read),
      .read_address_i (read_index),
      .read_data_o    (read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
      read_q <= '0;
      read_valid_q <= 1'b0;
    end else if (flush_i) begin
      landed_q <= '0;
      read_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      if (read) begin
        landed_q[read_index] <= 1'b0;
        read_q <= read_q + IndexPtrW'(1);
      end
      if (index_valid_i) landed_q[index_position_i] <= 1'b1;
      read_valid_q <= read;
    end
  end

  assign index_read_o = read_q;

  fn_vqdec_queue #(
      .WIDTH(NmDataW),
      .DEPTH(BeatQueueDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_valid_q),
      .in_ready_o (),
      .in_data_i  (read_data),
      .out_valid_o(beats_valid),
      .out_ready_i(beats_pop),
      .out_data_o (beats_head),
      .count_o    (beats_count)
  );

  // Slots
  logic [1:0] slot_ready_q;
  logic slot_q, release_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ready_q <= '0;
    end else if (flush_i) begin
      slot_ready_q <= '0;
    end else begin
      if (release_slot) slot_ready_q[slot_q] <= 1'b0;
      if (slot_set_i) slot_ready_q[slot_set_index_i] <= 1'b1;
    end
  end

  assign slot_ready_o = slot_ready_q;

  // Matrix walk of the lookup
  localparam int unsigned GoCopies = 6;
  localparam int unsigned LaneGroups = 4;
  localparam int unsigned HalfCopies = 8;

  matrix_t matrix;
  logic [SizeW-1:0] k_q;
  logic [10:0] tile_q;
  logic half_q;
  logic last_k, last_tile, last, row_end, go, go_next;
  logic s2_valid_q, s2_last_q;
  logic out_valid;
  logic [$clog2(OutQueueDepth+1)-1:0] out_count;

  // The decision of a cycle is a register, made in the cycle before from the next state of
  // everything it tests, and kept in copies: copy 0 moves the walk and the queues, copy 1 the
  // row and tile counters, and the others the read enables of a group of lane RAMs each. A flush
  // in the cycle of a decision only keeps its beat out of the output queue; every register that
  // the decision moves is cleared by the flush anyway.
  (* keep *) logic [GoCopies-1:0] go_q;

  assign go = go_q[0];
  assign matrix = matrices_q[retire_q[MatrixPtrW-2:0]];
  assign last_k = k_q == matrix.k_last;
  assign last_tile = tile_q == matrix.tile_last;
  assign last = last_k && last_tile;
  assign row_end = last_k || (k_q & matrix.span_mask) == matrix.span_mask;

  assign beats_pop = go && (half_q || last);
  assign release_slot = go && row_end;
  assign retire = go && last;

  // Next state of what the decision tests
  logic [MatrixPtrW-1:0] write_next, retire_next;
  logic [$clog2(BeatQueueDepth+1)-1:0] beats_next;
  logic [$clog2(OutQueueDepth+1)-1:0] out_next;
  logic [1:0] slot_ready_next;
  logic slot_next, half_next, s2_valid_next;

  always_comb begin
    write_next = write_q + MatrixPtrW'(matrix_valid_i);
    retire_next = retire_q + MatrixPtrW'(retire);
    beats_next = beats_count +
        ($clog2(BeatQueueDepth + 1))'(read_valid_q && 32'(beats_count) < BeatQueueDepth) -
        ($clog2(BeatQueueDepth + 1))'(beats_pop);
    out_next = out_count + ($clog2(OutQueueDepth + 1))'(s2_valid_q) -
        ($clog2(OutQueueDepth + 1))'(out_valid && draft_ready_i);
    slot_ready_next = slot_ready_q;
    if (release_slot) slot_ready_next[slot_q] = 1'b0;
    if (slot_set_i) slot_ready_next[slot_set_index_i] = 1'b1;
    slot_next = release_slot ? !slot_q : slot_q;
    half_next = go ? (last ? 1'b0 : !half_q) : half_q;
    s2_valid_next = go;
    go_next = !flush_i && retire_next != write_next && beats_next != '0 &&
        slot_ready_next[slot_next] && 32'(out_next) + 32'(s2_valid_next) < OutQueueDepth;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q <= '0;
    end else begin
      go_q <= {GoCopies{go_next}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q <= '0;
      tile_q <= '0;
    end else if (flush_i) begin
      k_q <= '0;
      tile_q <= '0;
    end else if (go_q[1]) begin
      k_q <= last_k ? '0 : k_q + SizeW'(1);
      tile_q <= last ? '0 : last_k ? tile_q + 11'd1 : tile_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
      slot_q <= 1'b0;
    end else if (flush_i) begin
      half_q <= 1'b0;
      slot_q <= 1'b0;
    end else begin
      half_q <= half_next;
      slot_q <= slot_next;
    end
  end

  // Copies of the slot and the half for the lane RAM addresses and index selects
  (* keep *)logic [LaneGroups-1:0] slot_copy_q;
  (* keep *)logic [HalfCopies-1:0] half_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_copy_q <= '0;
      half_copy_q <= '0;
    end else if (flush_i) begin
      slot_copy_q <= '0;
      half_copy_q <= '0;
    end else begin
      slot_copy_q <= {LaneGroups{slot_next}};
      half_copy_q <= {HalfCopies{half_next}};
    end
  end

  // Lane RAMs: word {slot, index[7:2]} holds four entries. The entry pick follows the read of
  // the cycle before, so it loads every cycle.
  logic [Lanes-1:0][1:0] pick_q;
  logic [Lanes-1:0][LaneWordW-1:0] lane_word;
  logic [WeightLanes*4-1:0] weights;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned Group = lane / (Lanes / LaneGroups);
    localparam int unsigned HalfCopy = lane / (Lanes / HalfCopies);
    logic [7:0] index;
    assign index = half_copy_q[HalfCopy] ? beats_head[NmDataW/2+lane*8+:8] : beats_head[lane*8+:8];

    fn_ram_1r1w #(
        .WIDTH(LaneWordW),
        .DEPTH(LaneDepth)
    ) u_book (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .write_enable_i (lane_write_i[lane]),
        .write_address_i(lane_address_i),
        .write_data_i   (lane_data_i),
        .read_enable_i  (go_q[2+Group]),
        .read_address_i ({slot_copy_q[Group], index[7:2]}),
        .read_data_o    (lane_word[lane])
    );

    always_ff @(posedge clk_i) begin
      pick_q[lane] <= index[1:0];
    end

    assign weights[lane*EntryW+:EntryW] = lane_word[lane][pick_q[lane]*EntryW+:EntryW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= go && !flush_i;
      s2_last_q  <= last;
    end
  end

  // Output queue
  draft_beat_t beat_in;

  assign beat_in.weights = weights;
  assign beat_in.last = s2_last_q;

  fn_vqdec_queue #(
      .WIDTH($bits(draft_beat_t)),
      .DEPTH(OutQueueDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (s2_valid_q && !flush_i),
      .in_ready_o (),
      .in_data_i  (beat_in),
      .out_valid_o(out_valid),
      .out_ready_i(draft_ready_i),
      .out_data_o (draft_o),
      .count_o    (out_count)
  );

  assign draft_valid_o = out_valid;
  // Weights handed over, counted one cycle later
  logic [7:0] weights_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weights_q <= '0;
    end else begin
      weights_q <= (out_valid && draft_ready_i) ? 8'(WeightLanes) : '0;
    end
  end

  assign weights_o = weights_q;
  assign busy_o = retire_q != write_q || out_valid || s2_valid_q;

  // Checks
  `FN_ASSERT(index_landed_once_a, index_valid_i |-> !landed_q[index_position_i])
  `FN_ASSERT(out_room_a, s2_valid_q |-> 32'(out_count) < OutQueueDepth)
  `FN_ASSERT(beats_room_a, read_valid_q |-> 32'(beats_count) < BeatQueueDepth)
  `FN_ASSERT(matrix_push_with_room_a, matrix_valid_i |-> matrix_room_o)
  `FN_ASSERT(read_of_ready_slot_a, go |-> slot_ready_q[slot_q])
  `FN_ASSERT(
      decision_a,
      go == (retire_q != write_q && beats_valid && slot_ready_q[slot_q] && 32'(out_count) + 32'(s2_valid_q) < OutQueueDepth))
  `FN_ASSERT(
      copies_agree_a,
      (go_q == '0 || go_q == '1) && slot_copy_q == {LaneGroups{slot_q}} && half_copy_q == {HalfCopies{half_q}})

endmodule
