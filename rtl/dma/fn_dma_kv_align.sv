// Realigner of K rows. The 128 slots of a K tile row start at any byte of the ring, so its four
// KVB words are cut from five aligned source words, which may come back in any order on either
// port. The words wait in a staging RAM per port until the whole row has arrived, and are then read
// out in order and shifted into place, one KVB word per cycle.

`include "fn_assert.svh"

module fn_dma_kv_align
  import fn_pkg::*;
  import fn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic                    row_free_o,
    output logic    [   KvRowW-1:0] row_id_o,
    input  logic                    alloc_i,
    input  kv_row_t                 alloc_row_i,
    input  logic                    issue_i,
    input  logic    [   KvRowW-1:0] issue_row_i,
    input  logic    [KvSourceW-1:0] issue_words_i,

    input epoch_t [NumCtx-1:0] epoch_i,
    input logic   [NumCtx-1:0] abort_i,

    input logic  [NumReadPorts-1:0]                stage_valid_i,
    input logic  [NumReadPorts-1:0][   KvRowW-1:0] stage_row_i,
    input logic  [NumReadPorts-1:0][KvSourceW-1:0] stage_word_i,
    input word_t [NumReadPorts-1:0]                stage_data_i,
    input logic  [NumReadPorts-1:0]                stage_error_i,

    output logic                    out_valid_o,
    input  logic                    out_ready_i,
    output lane_beat_t              out_o,
    output logic                    busy_o,
    output logic       [NumCtx-1:0] write_busy_o
);

  localparam int unsigned StageDepth = KvRows * 8;
  localparam int unsigned StageAddrW = $clog2(StageDepth);
  localparam int unsigned OutDepth = 4;

  // Staged words as the row table sees them, one cycle late. The row and word of a beat come
  // from the tracker of its read port, and their decode reaches every bit of the table.
  logic [NumReadPorts-1:0] staged_valid_q;
  logic [NumReadPorts-1:0][KvRowW-1:0] staged_row_q;
  logic [NumReadPorts-1:0][KvSourceW-1:0] staged_word_q;
  logic [NumReadPorts-1:0] staged_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_valid_q <= '0;
    end else begin
      staged_valid_q <= stage_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    staged_row_q   <= stage_row_i;
    staged_word_q  <= stage_word_i;
    staged_error_q <= stage_error_i;
  end

  // Row table
  logic [KvRows-1:0] used_d, used_q;
  logic [KvRows-1:0] stale_d, stale_q;
  logic [KvRows-1:0] ready_d, ready_q;
  logic [KvRows-1:0] failed_d, failed_q;
  kv_row_t [KvRows-1:0] row_q;
  logic [KvRows-1:0][KvSourceW-1:0] arrived_d, arrived_q;
  logic [KvRows-1:0][KvSourceW-1:0] issued_d, issued_q;
  logic [KvRows-1:0][KvSourceWords-1:0] from_port1_d, from_port1_q;

  always_comb begin
    row_free_o = 1'b0;
    row_id_o   = '0;
    for (int row = KvRows - 1; row >= 0; row--) begin
      if (!used_q[row]) begin
        row_free_o = 1'b1;
        row_id_o   = KvRowW'(row);
      end
    end
  end

  // Staging RAMs, one per port
  word_t [NumReadPorts-1:0] stage_read_data;
  logic read_enable;
  logic [StageAddrW-1:0] read_address;

  for (genvar port = 0; port < NumReadPorts; port++) begin : g_stage
    fn_ram_1r1w #(
        .WIDTH(WordW),
        .DEPTH(StageDepth)
    ) u_stage (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .write_enable_i (stage_valid_i[port]),
        .write_address_i({stage_row_i[port], stage_word_i[port]}),
        .write_data_i   (stage_data_i[port]),
        .read_enable_i  (read_enable),
        .read_address_i (read_address),
        .read_data_o    (stage_read_data[port])
    );
  end

  // Reader: one source word per cycle from the lowest ready row
  logic reading_d, reading_q;
  logic [KvRowW-1:0] read_row_d, read_row_q;
  logic [KvSourceW-1:0] read_word_d, read_word_q;
  logic [KvRowW-1:0] pick_row;
  logic pick_valid;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [1:0] in_flight;
  logic credit;
  logic last_read;

  always_comb begin
    pick_valid = 1'b0;
    pick_row   = '0;
    for (int row = KvRows - 1; row >= 0; row--) begin
      if (ready_q[row]) begin
        pick_valid = 1'b1;
        pick_row   = KvRowW'(row);
      end
    end
  end

  assign credit = 32'(out_count) + 32'(in_flight) < OutDepth;
  assign read_enable = reading_q && credit;
  assign read_address = {read_row_q, read_word_q};
  assign last_read = read_word_q == row_q[read_row_q].source_words - 1'b1;

  // Read pipeline: RAM read, then shift and combine
  typedef struct packed {
    logic port1;
    logic first;
    logic last;
    logic write;
    logic failed;
    logic aligned;
    logic [4:0] shift;
    spad_addr_t spad_addr;
    logic [1:0] word;
    ctx_t ctx;
    epoch_t epoch;
    logic [UnitW-1:0] unit;
  } read_meta_t;

  typedef struct packed {
    epoch_t epoch;
    lane_beat_t beat;
  } out_entry_t;

  logic meta_valid_q;
  read_meta_t meta_d, meta_q;
  word_t held_d, held_q;
  logic combine_valid_d, combine_valid_q;
  out_entry_t combine_d, combine_q;
  word_t source;

  always_comb begin
    meta_d = '0;
    meta_d.port1 = from_port1_q[read_row_q][read_word_q];
    meta_d.first = read_word_q == '0;
    meta_d.last = last_read;
    meta_d.write = !stale_q[read_row_q];
    meta_d.failed = failed_q[read_row_q];
    meta_d.aligned = row_q[read_row_q].shift == '0;
    meta_d.shift = row_q[read_row_q].shift;
    meta_d.spad_addr = row_q[read_row_q].spad_addr;
    meta_d.word = row_q[read_row_q].shift == '0 ? 2'(read_word_q) : 2'(read_word_q - 1'b1);
    meta_d.ctx = row_q[read_row_q].ctx;
    meta_d.epoch = row_q[read_row_q].epoch;
    meta_d.unit = row_q[read_row_q].unit;
  end

  assign source = meta_q.port1 ? stage_read_data[1] : stage_read_data[0];

  // Each KVB word takes the top of one source word and the bottom of the next
  always_comb begin
    word_t pair;
    pair = WordW'({source, held_q} >> {meta_q.shift, 3'd0});
    held_d = meta_valid_q ? source : held_q;
    combine_valid_d = meta_valid_q && (meta_q.aligned || !meta_q.first);
    combine_d = '0;
    combine_d.epoch = meta_q.epoch;
    combine_d.beat.req.write = 1'b1;
    combine_d.beat.req.addr = dest_add(meta_q.spad_addr, DestKvb, 16'(meta_q.word));
    combine_d.beat.req.wdata = meta_q.aligned ? source : pair;
    combine_d.beat.write = meta_q.write;
    combine_d.beat.done = meta_q.last;
    combine_d.beat.error = meta_q.failed;
    combine_d.beat.ctx = meta_q.ctx;
    combine_d.beat.unit = meta_q.unit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
      combine_valid_q <= 1'b0;
    end else begin
      meta_valid_q <= read_enable;
      combine_valid_q <= combine_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q <= meta_d;
    held_q <= held_d;
    combine_q <= combine_d;
  end

  assign in_flight = 2'(meta_valid_q) + 2'(combine_valid_q);

  out_entry_t out_head;
  logic out_pop;

  fn_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (combine_valid_q),
      .in_ready_o (),
      .in_data_i  (combine_q),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign out_pop = out_valid_o && out_ready_i;

  always_comb begin
    out_o = out_head.beat;
    out_o.write = out_head.beat.write && out_head.epoch == epoch_i[out_head.beat.ctx];
  end

  // Words of each context still to be written, from the RAM read to the FIFO output
  logic [NumCtx-1:0] queued_busy;

  fn_dma_ctx_count #(
      .PORTS(1),
      .MAX  (OutDepth)
  ) u_queued (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (combine_valid_q && combine_q.beat.write),
      .push_ctx_i(combine_q.beat.ctx),
      .pop_i     (out_pop && out_head.beat.write),
      .pop_ctx_i (out_head.beat.ctx),
      .busy_o    (queued_busy)
  );

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_write_busy
    assign write_busy_o[ctx] = queued_busy[ctx] ||
        (meta_valid_q && meta_q.write && meta_q.ctx == ctx_t'(ctx)) ||
        (combine_valid_q && combine_q.beat.write && combine_q.beat.ctx == ctx_t'(ctx));
  end

  // Row table and reader state
  always_comb begin
    used_d = used_q;
    stale_d = stale_q;
    ready_d = ready_q;
    failed_d = failed_q;
    arrived_d = arrived_q;
    issued_d = issued_q;
    from_port1_d = from_port1_q;
    reading_d = reading_q;
    read_row_d = read_row_q;
    read_word_d = read_word_q;

    for (int port = 0; port < NumReadPorts; port++) begin
      if (staged_valid_q[port]) begin
        arrived_d[staged_row_q[port]] = arrived_d[staged_row_q[port]] + 1'b1;
        from_port1_d[staged_row_q[port]][staged_word_q[port]] = port == 1;
        if (staged_error_q[port]) failed_d[staged_row_q[port]] = 1'b1;
      end
    end
    // No burst of a row is issued after its context is aborted, so a stale row whose issued
    // words have all arrived is complete. Its reads carry the write cleared.
    for (int row = 0; row < KvRows; row++) begin
      if (used_q[row] && !ready_q[row] && !(reading_q && read_row_q == KvRowW'(row)) &&
          (arrived_d[row] == row_q[row].source_words ||
           (stale_q[row] && arrived_d[row] == issued_q[row])))
        ready_d[row] = 1'b1;
      if (used_q[row] && abort_i[row_q[row].ctx]) stale_d[row] = 1'b1;
    end

    if (read_enable) begin
      read_word_d = read_word_q + 1'b1;
      if (last_read) begin
        reading_d = 1'b0;
        used_d[read_row_q] = 1'b0;
      end
    end
    if (!reading_q && pick_valid) begin
      reading_d = 1'b1;
      read_row_d = pick_row;
      read_word_d = '0;
      ready_d[pick_row] = 1'b0;
    end

    if (alloc_i) begin
      used_d[row_id_o] = 1'b1;
      stale_d[row_id_o] = 1'b0;
      ready_d[row_id_o] = 1'b0;
      failed_d[row_id_o] = 1'b0;
      arrived_d[row_id_o] = '0;
      issued_d[row_id_o] = '0;
    end
    if (issue_i) issued_d[issue_row_i] = issued_d[issue_row_i] + issue_words_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      stale_q <= '0;
      ready_q <= '0;
      failed_q <= '0;
      arrived_q <= '0;
      issued_q <= '0;
      reading_q <= 1'b0;
      read_row_q <= '0;
      read_word_q <= '0;
    end else begin
      used_q <= used_d;
      stale_q <= stale_d;
      ready_q <= ready_d;
      failed_q <= failed_d;
      arrived_q <= arrived_d;
      issued_q <= issued_d;
      reading_q <= reading_d;
      read_row_q <= read_row_d;
      read_word_q <= read_word_d;
    end
  end

  always_ff @(posedge clk_i) begin
    from_port1_q <= from_port1_d;
    if (alloc_i) row_q[row_id_o] <= alloc_row_i;
  end

  assign busy_o = used_q != '0 || meta_valid_q || combine_valid_q || out_valid_o;

  logic partial_read;
  assign partial_read = stale_q[read_row_q] &&
      arrived_q[read_row_q] != row_q[read_row_q].source_words;

  // Checks
  `FN_ASSERT(stage_into_used_row_a, stage_valid_i[0] |-> used_q[stage_row_i[0]])
  `FN_ASSERT(stage_into_used_row1_a, stage_valid_i[1] |-> used_q[stage_row_i[1]])
  `FN_ASSERT(staged_into_used_row_a, staged_valid_q[0] |-> used_q[staged_row_q[0]])
  `FN_ASSERT(staged_into_used_row1_a, staged_valid_q[1] |-> used_q[staged_row_q[1]])
  `FN_ASSERT(stage_word_range_a, stage_valid_i[0] |-> stage_word_i[0] < KvSourceW'(KvSourceWords))
  `FN_ASSERT(no_extra_words_a, arrived_q[read_row_q] <= KvSourceW'(KvSourceWords))
  `FN_ASSERT(alloc_needs_free_row_a, alloc_i |-> row_free_o)
  `FN_ASSERT(issue_into_used_row_a, issue_i && !alloc_i |-> used_q[issue_row_i])
  `FN_ASSERT(issue_first_into_new_row_a, issue_i && alloc_i |-> issue_row_i == row_id_o)
  `FN_ASSERT(no_extra_issue_a, issue_i |-> 32'(issued_d[issue_row_i]) <= KvSourceWords)
  `FN_ASSERT(arrived_after_issue_a,
             used_q[read_row_q] |-> arrived_q[read_row_q] <= issued_q[read_row_q])
  `FN_ASSERT(queued_word_in_fifo_a, queued_busy != '0 |-> out_valid_o)
  `FN_ASSERT(out_never_full_a, combine_valid_q |-> out_count < ($clog2(OutDepth + 1))'(OutDepth))
  `FN_COVER(unaligned_row_c, combine_valid_q && !meta_q.aligned)
  `FN_COVER(old_word_dropped_c, out_pop && out_head.beat.write && !out_o.write)
  `FN_COVER(partial_row_dropped_c, read_enable && read_word_q == '0 && partial_read)

endmodule
