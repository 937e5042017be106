// Squash properties of the K realigner

`include "fn_assert.svh"

module fn_dma_kv_align_squash_props
  import fn_pkg::*;
  import fn_dma_pkg::*;
#(
    localparam int unsigned OutDepth = 4,
    localparam int unsigned OutPointerW = $clog2(OutDepth),
    localparam int unsigned OutCountW = $clog2(OutDepth + 1),
    localparam int unsigned OutEntryW = $bits(epoch_t) + $bits(lane_beat_t)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 row_free_o,
    input logic    [KvRowW-1:0] row_id_o,
    input logic                 alloc_i,
    input kv_row_t              alloc_row_i,
    input logic    [NumCtx-1:0] abort_i,
    input logic                 read_enable,
    input logic                 last_read,
    input logic    [KvRowW-1:0] read_row_q,
    input logic    [KvRows-1:0] used_q,
    input kv_row_t [KvRows-1:0] row_q,
    input logic                 meta_valid_q,
    input logic                 combine_valid_q,
    input logic                 out_valid_o,
    input logic                 busy_o,
    input logic                 meta_write,
    input epoch_t  [NumCtx-1:0] epoch_i,
    input logic                 combine_write,
    input logic                 out_pop,
    input logic                 out_write,
    input logic    [NumCtx-1:0] write_busy_o,
    input logic    [KvRows-1:0] stale_q,

    // Read pipeline, output FIFO and its count per context
    input ctx_t meta_ctx,
    input epoch_t meta_epoch,
    input ctx_t combine_ctx,
    input epoch_t combine_epoch,
    input logic [OutCountW-1:0] out_count,
    input logic [OutPointerW-1:0] out_read_pointer,
    input logic [OutPointerW-1:0] out_write_pointer,
    input logic [OutEntryW-1:0] out_storage[OutDepth],
    input logic [NumCtx-1:0][OutCountW-1:0] queued_count
);

  // Rows from their allocation to the read of their last word, and whether their context was
  // aborted since
  logic [KvRows-1:0] held_q, aborted_q;
  logic read_aborted, read_clean;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      aborted_q <= '0;
    end else begin
      for (int row = 0; row < KvRows; row++) begin
        if (held_q[row] && abort_i[row_q[row].ctx]) aborted_q[row] <= 1'b1;
      end
      if (read_enable && last_read) held_q[read_row_q] <= 1'b0;
      if (alloc_i) begin
        held_q[row_id_o] <= 1'b1;
        aborted_q[row_id_o] <= 1'b0;
      end
    end
  end

  assign read_aborted = read_enable && aborted_q[read_row_q];
  assign read_clean   = read_enable && !aborted_q[read_row_q];

  // The write flag of a read is taken from the row one cycle later, so it is checked there
  logic read_aborted_q, read_clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_aborted_q <= 1'b0;
      read_clean_q   <= 1'b0;
    end else begin
      read_aborted_q <= read_aborted;
      read_clean_q   <= read_clean;
    end
  end

  // Words from the RAM read to the FIFO output: the read stage, the combine stage and a shadow of
  // the FIFO, each with its context, its write flag and whether it is old (its row aborted or of
  // another epoch at the read, or its context aborted or given a new epoch since)
  logic [NumCtx-1:0] touched, stage_write, stage_old, queued_write, waiting_write;
  ctx_t read_ctx_q, combine_ctx_q;
  logic read_old_q, combine_old_q;
  logic contract_kept, head_queued, head_old, head_current;
  logic pointers_mirrored, occupancy_mirrored, entries_mirrored, count_mirrored;
  epoch_t [NumCtx-1:0] epoch_last;
  logic epoch_seen, contract_was_kept;

  always_comb begin
    stage_write = '0;
    stage_old   = '0;
    if (meta_valid_q && meta_write) begin
      stage_write[read_ctx_q] = 1'b1;
      if (read_old_q) stage_old[read_ctx_q] = 1'b1;
    end
    if (combine_valid_q && combine_write) begin
      stage_write[combine_ctx_q] = 1'b1;
      if (combine_old_q) stage_old[combine_ctx_q] = 1'b1;
    end
  end

  assign waiting_write = stage_write | queued_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_old_q <= 1'b0;
      read_ctx_q <= '0;
      combine_old_q <= 1'b0;
      combine_ctx_q <= '0;
    end else begin
      read_ctx_q <= row_q[read_row_q].ctx;
      read_old_q <= aborted_q[read_row_q] ||
          row_q[read_row_q].epoch != epoch_i[row_q[read_row_q].ctx];
      combine_ctx_q <= read_ctx_q;
      combine_old_q <= read_old_q || touched[read_ctx_q];
    end
  end

  fn_squash_queue_shadow #(
      .DEPTH(OutDepth)
  ) u_out_shadow (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .epoch_i              (epoch_i),
      .abort_i              (abort_i),
      .push_i               (combine_valid_q),
      .push_write_i         (combine_write),
      .push_old_i           (combine_old_q || touched[combine_ctx_q]),
      .push_ctx_i           (combine_ctx_q),
      .pop_i                (out_pop),
      .outside_old_i        (stage_old),
      .touched_o            (touched),
      .queued_write_o       (queued_write),
      .contract_kept_o      (contract_kept),
      .head_valid_o         (head_queued),
      .head_old_o           (head_old),
      .head_current_o       (head_current),
      .queue_read_pointer_i (out_read_pointer),
      .queue_write_pointer_i(out_write_pointer),
      .queue_count_i        (out_count),
      .queue_storage_i      (out_storage),
      .queue_write_count_i  (queued_count),
      .pointers_mirrored_o  (pointers_mirrored),
      .occupancy_mirrored_o (occupancy_mirrored),
      .entries_mirrored_o   (entries_mirrored),
      .count_mirrored_o     (count_mirrored),
      .epoch_last_o         (epoch_last),
      .epoch_seen_o         (epoch_seen),
      .contract_was_kept_o  (contract_was_kept)
  );

  // Invariants of the queued proof
  // The read and combine stages follow the epoch rules of the FIFO entries (see the shadow).
  logic read_stage_mirrored, combine_stage_mirrored;

  always_comb begin
    read_stage_mirrored = !meta_valid_q ||
        (read_ctx_q == meta_ctx &&
         (!meta_write ||
          (read_old_q ? meta_epoch != epoch_last[meta_ctx] : meta_epoch == epoch_last[meta_ctx])));
    combine_stage_mirrored = !combine_valid_q ||
        (combine_ctx_q == combine_ctx &&
         (!combine_write ||
          (combine_old_q ?
               (!contract_was_kept || combine_epoch != epoch_last[combine_ctx]) :
               combine_epoch == epoch_last[combine_ctx])));
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The read side allocates only free rows
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) assume (!alloc_i || row_free_o);
  end

  // Proof form
  always_comb begin
    if (rst_ni) begin
      aborted_row_not_written_i : assert (!(read_aborted_q && meta_write));
      clean_row_written_i : assert (!(read_clean_q && !meta_write));
      held_row_busy_i : assert (held_q == '0 || busy_o);
    end
  end

  // Words read out of the staging RAMs, proved by induction in a job of its own
  // (fn_dma_kv_align_words.sby)
`ifdef FN_QUEUED_PROOF
  always_comb begin
    if (rst_ni) begin
      queued_old_not_written_i : assert (!(head_old && contract_kept && out_write));
      queued_current_written_i : assert (!(head_current && !out_write));
      waiting_word_busy_i : assert ((waiting_write & ~write_busy_o) == '0);
      queue_in_step_i : assert (out_valid_o == head_queued);
      rows_mirrored_i : assert (held_q == used_q && aborted_q == stale_q);
      read_stage_mirrored_i : assert (read_stage_mirrored);
      combine_stage_mirrored_i : assert (combine_stage_mirrored);
      out_credit_kept_i :
      assert (32'(out_count) + 32'(meta_valid_q) + 32'(combine_valid_q) <= OutDepth);
      out_pointers_i : assert (out_write_pointer == OutPointerW'(out_read_pointer + out_count));
      shadow_pointers_i : assert (pointers_mirrored);
      shadow_occupancy_i : assert (occupancy_mirrored);
      shadow_entries_i : assert (entries_mirrored);
      queued_count_i : assert (count_mirrored);
      words_after_first_cycle_i :
      assert (epoch_seen || !(meta_valid_q || combine_valid_q || out_count != '0));
    end
  end

  always_comb begin
    if (rst_ni) begin
      queued_old_dropped_c : cover (head_old && contract_kept);
      queued_current_written_c : cover (head_current && out_write);
    end
  end
`endif
`else
  // Simulation form
  `FN_ASSERT(aborted_row_not_written_a, read_aborted |=> !meta_write)
  `FN_ASSERT(clean_row_written_a, read_clean |=> meta_write)
  `FN_ASSERT(held_row_busy_a, held_q != '0 |-> busy_o)
  `FN_ASSERT(queued_old_not_written_a, head_old && contract_kept |-> !out_write)
  `FN_ASSERT(queued_current_written_a, head_current |-> out_write)
  `FN_ASSERT(waiting_word_busy_a, (waiting_write & ~write_busy_o) == '0)
  `FN_ASSERT(queue_in_step_a, out_valid_o == head_queued)
  `FN_ASSERT(rows_mirrored_a, held_q == used_q && aborted_q == stale_q)
  `FN_ASSERT(read_stage_mirrored_a, read_stage_mirrored)
  `FN_ASSERT(combine_stage_mirrored_a, combine_stage_mirrored)
  `FN_ASSERT(out_credit_kept_a,
             32'(out_count) + 32'(meta_valid_q) + 32'(combine_valid_q) <= OutDepth)
  `FN_ASSERT(out_pointers_a, out_write_pointer == OutPointerW'(out_read_pointer + out_count))
  `FN_ASSERT(shadow_pointers_a, pointers_mirrored)
  `FN_ASSERT(shadow_occupancy_a, occupancy_mirrored)
  `FN_ASSERT(shadow_entries_a, entries_mirrored)
  `FN_ASSERT(queued_count_a, count_mirrored)
  `FN_ASSERT(words_after_first_cycle_a,
             epoch_seen || !(meta_valid_q || combine_valid_q || out_count != '0))
`endif

endmodule

bind fn_dma_kv_align fn_dma_kv_align_squash_props u_fn_dma_kv_align_squash_props (
    .*,
    .meta_write       (meta_q.write),
    .combine_write    (combine_q.beat.write),
    .out_write        (out_o.write),
    .meta_ctx         (meta_q.ctx),
    .meta_epoch       (meta_q.epoch),
    .combine_ctx      (combine_q.beat.ctx),
    .combine_epoch    (combine_q.epoch),
    .out_read_pointer (u_out.read_pointer_q),
    .out_write_pointer(u_out.write_pointer_q),
    .out_storage      (u_out.storage_q),
    .queued_count     ({u_queued.g_ctx[1].count_q, u_queued.g_ctx[0].count_q})
);
