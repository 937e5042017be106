// Draft decompressor: NMS read manager and 32-lane codebook lookup. Each context holds one DWL
// command at a time (DLOAD or NMSCOPY), and NMSCOPY beats go to the TB on two write lanes. DLOAD
// codebooks fill the idle slot of the lane RAMs while the other slot serves the lookup, which turns
// 32 indices per cycle into 128 INT4 weights.

`include "fn_assert.svh"

module fn_vqdec
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_vqdec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output nm_rd_req_t m_axi_nm_req_o,
    input  nm_rd_rsp_t m_axi_nm_rsp_i,

    input  epoch_t [NumCtx-1:0] epoch_i,
    input  logic   [NumCtx-1:0] abort_i,
    output logic   [NumCtx-1:0] busy_o,

    input  logic [NumCtx-1:0] cmd_valid_i,
    output logic [NumCtx-1:0] cmd_ready_o,
    input  cmd_t [NumCtx-1:0] cmd_i,
    output logic [NumCtx-1:0] cpl_valid_o,
    output cpl_t [NumCtx-1:0] cpl_o,

    output logic        draft_valid_o,
    input  logic        draft_ready_i,
    output draft_beat_t draft_o,

    output logic      [1:0] spad_wr_valid_o,
    input  logic      [1:0] spad_wr_ready_i,
    output spad_req_t [1:0] spad_wr_o,
    input  logic      [1:0] spad_wr_done_i,

    output logic fault_valid_o,
    output fault_t fault_o,
    output logic [NumCtx-1:0] stale_error_o,

    output logic       cb_read_o,
    output logic [7:0] weights_o
);

  localparam ctx_t DraftCtx = 1'b1;

  // Ready outputs stay low in reset
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Commands
  logic [NumCtx-1:0] accept, start, active_q, cpl_valid_q;
  epoch_t [NumCtx-1:0] cmd_epoch_q;
  cpl_t   [NumCtx-1:0] cpl_q;
  logic [NumCtx-1:0] burst_valid, burst_take, gen_done;
  burst_t [NumCtx-1:0] burst;
  logic [NumCtx-1:0] pending_zero, error, lane_busy;
  logic matrix_room, matrix_push, stream_busy;
  matrix_t matrix;
  draft_load_ops_t draft_ops;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
    localparam ctx_t Ctx = ctx_t'(ctx);
    logic finish;

    // A command of an aborted epoch is taken and dropped
    assign cmd_ready_o[ctx] = enable_q && !active_q[ctx] && (Ctx != DraftCtx || matrix_room);
    assign accept[ctx] = cmd_valid_i[ctx] && cmd_ready_o[ctx];
    assign start[ctx] = accept[ctx] && !abort_i[ctx] && cmd_i[ctx].epoch == epoch_i[ctx];

    fn_vqdec_gen u_gen (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (start[ctx]),
        .cmd_i        (cmd_i[ctx]),
        .abort_i      (abort_i[ctx]),
        .burst_valid_o(burst_valid[ctx]),
        .burst_take_i (burst_take[ctx]),
        .burst_o      (burst[ctx]),
        .done_o       (gen_done[ctx])
    );

    // Completion once every burst is issued and every word is in place
    assign finish = active_q[ctx] && gen_done[ctx] && pending_zero[ctx] && !error[ctx] &&
        !abort_i[ctx];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[ctx] <= 1'b0;
        cmd_epoch_q[ctx] <= '0;
        cpl_valid_q[ctx] <= 1'b0;
        cpl_q[ctx] <= '0;
      end else begin
        cpl_valid_q[ctx] <= finish;
        cpl_q[ctx] <= '{ctx: Ctx, epoch: cmd_epoch_q[ctx]};
        if (abort_i[ctx] || finish) begin
          active_q[ctx] <= 1'b0;
        end else if (start[ctx]) begin
          active_q[ctx] <= 1'b1;
          cmd_epoch_q[ctx] <= cmd_i[ctx].epoch;
        end
      end
    end

    assign busy_o[ctx] = active_q[ctx] || lane_busy[ctx] || (Ctx == DraftCtx && stream_busy);
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  // Matrix of an accepted DLOAD
  assign draft_ops = draft_load_ops_t'(cmd_i[DraftCtx].operands);
  assign matrix_push = start[DraftCtx] && cmd_i[DraftCtx].opcode == OpDraftLoad;

  always_comb begin
    matrix.k_last = cmd_i[DraftCtx].size_a - SizeW'(1);
    matrix.tile_last = 11'((cmd_i[DraftCtx].size_b - SizeW'(1)) >> 7);
    matrix.span_mask = draft_ops.block_span_log2 >= 5'(SizeW) ? '1 :
        ~({SizeW{1'b1}} << draft_ops.block_span_log2);
    case (draft_ops.block_lanes)
      6'd2: matrix.lanes_log2 = 3'd1;
      6'd4: matrix.lanes_log2 = 3'd2;
      6'd8: matrix.lanes_log2 = 3'd3;
      6'd16: matrix.lanes_log2 = 3'd4;
      6'd32: matrix.lanes_log2 = 3'd5;
      default: matrix.lanes_log2 = 3'd0;
    endcase
  end

  // Read manager
  logic fifo_write, book_end;
  kind_e fifo_kind;
  logic [IndexPtrW-2:0] fifo_position;
  logic [NmDataW-1:0] fifo_data;
  logic [BookPtrW-2:0] book_end_position;
  logic [IndexPtrW-1:0] index_read;
  logic [BookPtrW-1:0] book_read;

  fn_vqdec_rd u_rd (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .m_axi_nm_req_o     (m_axi_nm_req_o),
      .m_axi_nm_rsp_i     (m_axi_nm_rsp_i),
      .epoch_i            (epoch_i),
      .abort_i            (abort_i),
      .burst_valid_i      (burst_valid),
      .burst_take_o       (burst_take),
      .burst_i            (burst),
      .draft_flush_i      (abort_i[DraftCtx]),
      .index_read_i       (index_read),
      .book_read_i        (book_read),
      .fifo_write_o       (fifo_write),
      .fifo_kind_o        (fifo_kind),
      .fifo_position_o    (fifo_position),
      .fifo_data_o        (fifo_data),
      .book_end_o         (book_end),
      .book_end_position_o(book_end_position),
      .pending_zero_o     (pending_zero),
      .error_o            (error),
      .lane_busy_o        (lane_busy),
      .spad_wr_valid_o    (spad_wr_valid_o),
      .spad_wr_ready_i    (spad_wr_ready_i),
      .spad_wr_o          (spad_wr_o),
      .spad_wr_done_i     (spad_wr_done_i),
      .fault_valid_o      (fault_valid_o),
      .fault_o            (fault_o),
      .stale_error_o      (stale_error_o)
  );

  // Codebooks
  matrix_t [NumMatrices-1:0] matrices;
  logic [MatrixPtrW-1:0] matrix_write;
  logic [1:0] slot_ready;
  logic slot_set, slot_set_index;
  logic [Lanes-1:0] lane_write;
  logic [LaneAddrW-1:0] lane_address;
  logic [LaneWordW-1:0] lane_data;

  fn_vqdec_books u_books (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (abort_i[DraftCtx]),
      .beat_valid_i       (fifo_write && fifo_kind == KindBook),
      .beat_position_i    (fifo_position[BookPtrW-2:0]),
      .beat_data_i        (fifo_data),
      .book_end_i         (book_end),
      .book_end_position_i(book_end_position),
      .read_pointer_o     (book_read),
      .matrices_i         (matrices),
      .matrix_write_i     (matrix_write),
      .slot_ready_i       (slot_ready),
      .slot_set_o         (slot_set),
      .slot_set_index_o   (slot_set_index),
      .lane_write_o       (lane_write),
      .lane_address_o     (lane_address),
      .lane_data_o        (lane_data),
      .cb_read_o          (cb_read_o)
  );

  // Lookup
  fn_vqdec_stream u_stream (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (abort_i[DraftCtx]),
      .matrix_valid_i  (matrix_push),
      .matrix_i        (matrix),
      .matrix_room_o   (matrix_room),
      .matrices_o      (matrices),
      .matrix_write_o  (matrix_write),
      .index_valid_i   (fifo_write && fifo_kind == KindIndex),
      .index_position_i(fifo_position),
      .index_data_i    (fifo_data),
      .index_read_o    (index_read),
      .slot_set_i      (slot_set),
      .slot_set_index_i(slot_set_index),
      .slot_ready_o    (slot_ready),
      .lane_write_i    (lane_write),
      .lane_address_i  (lane_address),
      .lane_data_i     (lane_data),
      .draft_valid_o   (draft_valid_o),
      .draft_ready_i   (draft_ready_i),
      .draft_o         (draft_o),
      .weights_o       (weights_o),
      .busy_o          (stream_busy)
  );

  // Checks
  `FN_ASSERT(dload_in_draft_context_a, cmd_valid_i[0] |-> cmd_i[0].opcode inside {OpNmsCopy})
  `FN_ASSERT(dwl_opcode_a, cmd_valid_i[1] |-> cmd_i[1].opcode inside {OpNmsCopy, OpDraftLoad})
  `FN_ASSERT(command_context_a, cmd_valid_i[1] |-> cmd_i[1].ctx == DraftCtx)
  `FN_ASSERT_KNOWN(busy_known_a, busy_o)
  `FN_ASSERT_KNOWN(draft_valid_known_a, draft_valid_o)
  `FN_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)

endmodule
