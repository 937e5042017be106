// Activation lane: per-token scales, activation rows and scale-table words from the TB.
// Rows are read once per tile and run ahead of the issue stage by up to a FIFO of eight
// words, possibly into later commands. Table words are read only for the command at the
// issue stage, because they share the group scale queue with stream scales.

`include "fn_assert.svh"

module fn_tensor_afetch
  import fn_pkg::*;
  import fn_fp_pkg::*;
  import fn_tensor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  matmul_t   [NumSlots-1:0]                 slots_i,
    input  logic      [NumSlots-1:0][TokenLanes-1:0] slot_lanes_i,
    input  slot_ptr_t                                alloc_ptr_i,
    input  logic      [NumSlots-1:0]                 slot_aborted_i,
    input  slot_ptr_t                                issue_ptr_i,
    output logic                                     done_valid_o,
    output slot_t                                    done_slot_o,
    output logic      [NumSlots-1:0]                 pending_o,

    output logic                         ascale_valid_o,
    output slot_t                        ascale_slot_o,
    output logic  [TokenLanes-1:0][31:0] ascale_o,

    output logic      spad_valid_o,
    input  logic      spad_ready_i,
    output spad_req_t spad_o,
    input  logic      spad_rsp_valid_i,
    input  spad_rsp_t spad_rsp_i,

    output word_t head_o,
    output slot_t head_slot_o,
    output logic  head_valid_o,
    input  logic  pop_i,

    input  logic  [ScaleCountW-1:0] scale_filled_i,
    output logic                    table_write_o,
    output word_t                   table_word_o
);

  localparam int unsigned PendingW = $clog2(ActTagDepth + 1);

  typedef struct packed {
    slot_t slot;
    word_t data;
  } act_entry_t;

  // Row walk
  slot_ptr_t row_ptr_d, row_ptr_q;
  slot_t row_slot;
  logic row_scale_sent_d, row_scale_sent_q;
  tile_t row_tile_d, row_tile_q;
  size_t row_word_d, row_word_q;
  logic [ActCountW-1:0] row_inflight_d, row_inflight_q;

  // Table walk
  slot_ptr_t table_ptr_d, table_ptr_q;
  slot_t table_slot;
  logic table_active_d, table_active_q;
  tile_t table_tile_d, table_tile_q;
  group_count_t table_group_d, table_group_q;
  logic [2:0] table_word_d, table_word_q;
  tb_addr_t table_addr_d, table_addr_q;
  logic [ScaleCountW-1:0] table_inflight_d, table_inflight_q;

  // Request register
  logic request_valid_d, request_valid_q;
  tb_addr_t request_addr_d, request_addr_q;
  act_tag_t request_tag;

  logic [NumSlots-1:0][PendingW-1:0] pending_d, pending_q;

  // The slot record serves every unit, and each reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  matmul_t row_job, table_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic load, row_done, table_done;
  logic want_scale, want_table, want_row;
  logic take_scale, take_table, take_row;
  size_t row_word_last;
  logic [ActCountW-1:0] act_count;
  logic act_in_ready;
  logic [ActTagCountW-1:0] tag_count;
  logic tag_in_ready, tag_valid;
  act_tag_t tag_head;
  logic [ScaleCountW-1:0] table_free;

  assign row_slot = row_ptr_q[SlotW-1:0];
  assign table_slot = table_ptr_q[SlotW-1:0];
  assign row_job = slots_i[row_slot];
  assign table_job = slots_i[table_slot];
  assign row_word_last = (row_job.k - 1'b1) >> 2;
  assign table_free = ScaleCountW'(ScaleQueueWords) - scale_filled_i - table_inflight_q;

  // Request choice: scales first, then table words, then rows
  always_comb begin
    want_scale = row_ptr_q != alloc_ptr_i && !slot_aborted_i[row_slot] && !row_scale_sent_q;
    want_row = row_ptr_q != alloc_ptr_i && !slot_aborted_i[row_slot] && row_scale_sent_q &&
        row_inflight_q + act_count < ActCountW'(ActFifoDepth);
    want_table = table_ptr_q != alloc_ptr_i && !slot_aborted_i[table_slot] &&
        table_active_q && table_ptr_q == issue_ptr_i &&
        (table_word_q != '0 || table_free >= ScaleCountW'(ScaleWords));

    load = (!request_valid_q || spad_ready_i) && tag_in_ready;
    take_scale = load && want_scale;
    take_table = load && !want_scale && want_table;
    take_row = load && !want_scale && !want_table && want_row;
  end

  always_comb begin
    request_tag.kind = ActReadRows;
    request_tag.slot = row_slot;
    request_addr_d   = request_addr_q;
    if (take_scale) begin
      request_tag.kind = ActReadScale;
      request_addr_d   = row_job.act_scale_addr;
    end else if (take_table) begin
      request_tag.kind = ActReadTable;
      request_tag.slot = table_slot;
      request_addr_d   = table_addr_q;
    end else if (take_row) begin
      request_addr_d = row_job.act_addr + tb_addr_t'(row_word_q);
    end
    request_valid_d = take_scale || take_table || take_row || (request_valid_q && !spad_ready_i);
  end

  assign spad_valid_o = request_valid_q;
  assign spad_o.write = 1'b0;
  assign spad_o.addr  = SpadTbBase | spad_addr_t'(request_addr_q);
  assign spad_o.wdata = '0;

  // Row walk
  always_comb begin
    row_ptr_d = row_ptr_q;
    row_scale_sent_d = row_scale_sent_q || take_scale;
    row_tile_d = row_tile_q;
    row_word_d = row_word_q;
    row_done = 1'b0;

    if (take_row) begin
      row_word_d = row_word_q + 1'b1;
      if (row_word_q == row_word_last) begin
        row_word_d = '0;
        row_tile_d = row_tile_q + 1'b1;
        if (row_tile_q == row_job.tiles - 1'b1) begin
          row_done = 1'b1;
        end
      end
    end
    if (row_ptr_q != alloc_ptr_i && slot_aborted_i[row_slot]) begin
      row_done = 1'b1;
    end

    if (row_done) begin
      row_ptr_d = row_ptr_q + 1'b1;
      row_scale_sent_d = 1'b0;
      row_tile_d = '0;
      row_word_d = '0;
    end
  end

  assign done_valid_o = row_done;
  assign done_slot_o  = row_slot;

  // Table walk
  always_comb begin
    table_ptr_d = table_ptr_q;
    table_active_d = table_active_q;
    table_tile_d = table_tile_q;
    table_group_d = table_group_q;
    table_word_d = table_word_q;
    table_addr_d = table_addr_q;
    table_done = 1'b0;

    if (table_ptr_q != alloc_ptr_i && !table_active_q) begin
      if (table_job.scale_mode == ScaleTable && !slot_aborted_i[table_slot]) begin
        table_active_d = 1'b1;
        table_addr_d   = tb_addr_t'(table_job.scale);
        table_tile_d   = '0;
        table_group_d  = '0;
        table_word_d   = '0;
      end else begin
        table_done = 1'b1;
      end
    end

    if (take_table) begin
      table_addr_d = table_addr_q + 1'b1;
      table_word_d = table_word_q + 1'b1;
      if (table_word_q == 3'(ScaleWords - 1)) begin
        table_group_d = table_group_q + 1'b1;
        if (table_group_q == table_job.groups - 1'b1) begin
          table_group_d = '0;
          table_tile_d  = table_tile_q + 1'b1;
          if (table_tile_q == table_job.tiles - 1'b1) begin
            table_done = 1'b1;
          end
        end
      end
    end
    if (table_active_q && slot_aborted_i[table_slot]) begin
      table_done = 1'b1;
    end

    if (table_done) begin
      table_ptr_d = table_ptr_q + 1'b1;
      table_active_d = 1'b0;
    end
  end

  // Responses
  logic response_rows, response_scale, response_table;
  logic  scale_convert_valid;
  slot_t scale_slot_q;

  assign response_rows  = spad_rsp_valid_i && tag_head.kind == ActReadRows;
  assign response_scale = spad_rsp_valid_i && tag_head.kind == ActReadScale;
  assign response_table = spad_rsp_valid_i && tag_head.kind == ActReadTable;
  assign table_write_o  = response_table;
  assign table_word_o   = spad_rsp_i.rdata;

  always_comb begin
    row_inflight_d   = row_inflight_q + ActCountW'(take_row) - ActCountW'(response_rows);
    table_inflight_d = table_inflight_q + ScaleCountW'(take_table) - ScaleCountW'(response_table);
    for (int slot = 0; slot < NumSlots; slot++) begin
      pending_d[slot] = pending_q[slot];
      if (load && (take_scale || take_table || take_row) && request_tag.slot == slot_t'(slot)) begin
        pending_d[slot] = pending_d[slot] + 1'b1;
      end
      if (spad_rsp_valid_i && tag_head.slot == slot_t'(slot)) begin
        pending_d[slot] = pending_d[slot] - 1'b1;
      end
      pending_o[slot] = pending_q[slot] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_ptr_q <= '0;
      row_scale_sent_q <= 1'b0;
      row_tile_q <= '0;
      row_word_q <= '0;
      row_inflight_q <= '0;
      table_ptr_q <= '0;
      table_active_q <= 1'b0;
      table_tile_q <= '0;
      table_group_q <= '0;
      table_word_q <= '0;
      table_addr_q <= '0;
      table_inflight_q <= '0;
      request_valid_q <= 1'b0;
      request_addr_q <= '0;
      pending_q <= '0;
      scale_slot_q <= '0;
    end else begin
      row_ptr_q <= row_ptr_d;
      row_scale_sent_q <= row_scale_sent_d;
      row_tile_q <= row_tile_d;
      row_word_q <= row_word_d;
      row_inflight_q <= row_inflight_d;
      table_ptr_q <= table_ptr_d;
      table_active_q <= table_active_d;
      table_tile_q <= table_tile_d;
      table_group_q <= table_group_d;
      table_word_q <= table_word_d;
      table_addr_q <= table_addr_d;
      table_inflight_q <= table_inflight_d;
      request_valid_q <= request_valid_d;
      request_addr_q <= request_addr_d;
      pending_q <= pending_d;
      scale_slot_q <= tag_head.slot;
    end
  end

  // Read kinds in request order
  fn_fifo #(
      .WIDTH($bits(act_tag_t)),
      .DEPTH(ActTagDepth)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take_scale || take_table || take_row),
      .in_ready_o (tag_in_ready),
      .in_data_i  (request_tag),
      .out_valid_o(tag_valid),
      .out_ready_i(spad_rsp_valid_i),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  // Activation rows
  act_entry_t act_in, act_out;
  assign act_in.slot = tag_head.slot;
  assign act_in.data = spad_rsp_i.rdata;

  fn_fifo #(
      .WIDTH($bits(act_entry_t)),
      .DEPTH(ActFifoDepth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (response_rows),
      .in_ready_o (act_in_ready),
      .in_data_i  (act_in),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (act_out),
      .count_o    (act_count)
  );

  assign head_o = act_out.data;
  assign head_slot_o = act_out.slot;

  // Per-token scales to FP32
  logic [TokenLanes-1:0] convert_valid;
  for (genvar token = 0; token < TokenLanes; token++) begin : g_scale
    fn_fp16_to_fp32 u_convert (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (response_scale),
        .used_i  (slot_lanes_i[tag_head.slot][token]),
        .value_i (fp16_t'(spad_rsp_i.rdata[token*FP16_WIDTH+:FP16_WIDTH])),
        .valid_o (convert_valid[token]),
        .result_o(ascale_o[token])
    );
  end

  assign scale_convert_valid = convert_valid[0];
  assign ascale_valid_o = scale_convert_valid;
  assign ascale_slot_o = scale_slot_q;

  // Checks
  `FN_ASSERT(scale_units_agree_a, convert_valid == '0 || convert_valid == '1)
  `FN_ASSERT(response_expected_a, spad_rsp_valid_i |-> tag_valid)
  `FN_ASSERT(rows_have_room_a, response_rows |-> act_in_ready)
  `FN_ASSERT(pop_has_data_a, pop_i |-> head_valid_o)
  `FN_ASSERT(table_in_space_a, table_inflight_q + scale_filled_i <= ScaleCountW'(ScaleQueueWords))
  `FN_ASSERT(tag_count_a, tag_count <= ActTagCountW'(ActTagDepth))
  `FN_ASSERT_HANDSHAKE(request_a, spad_valid_o, spad_ready_i, spad_o)

endmodule
