// Old-epoch K rows of the realigner: a row whose context was aborted while the row was held is
// read out with the write cleared, so its staged words reach no KVB word, and a row that was never
// aborted is written. A word already read out when its context is aborted leaves the output FIFO
// with the write cleared, and keeps its context busy until it leaves.

`include "fn_assert.svh"

module fn_dma_kv_align_squash_props
  import fn_pkg::*;
  import fn_dma_pkg::*;
(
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
    input logic    [NumCtx-1:0] write_busy_o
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
  localparam int unsigned OutDepth = 4;

  logic [NumCtx-1:0] touched, stage_write, stage_old, queued_write, waiting_write;
  ctx_t read_ctx_q, combine_ctx_q;
  logic read_old_q, combine_old_q;
  logic contract_kept, head_queued, head_old, head_current;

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
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .epoch_i        (epoch_i),
      .abort_i        (abort_i),
      .push_i         (combine_valid_q),
      .push_write_i   (combine_write),
      .push_old_i     (combine_old_q || touched[combine_ctx_q]),
      .push_ctx_i     (combine_ctx_q),
      .pop_i          (out_pop),
      .outside_old_i  (stage_old),
      .touched_o      (touched),
      .queued_write_o (queued_write),
      .contract_kept_o(contract_kept),
      .head_valid_o   (head_queued),
      .head_old_o     (head_old),
      .head_current_o (head_current)
  );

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

  // Words read out of the staging RAMs, a bounded proof of its own (fn_dma_kv_align_words.sby)
`ifdef FN_QUEUED_PROOF
  always_comb begin
    if (rst_ni) begin
      queued_old_not_written_i : assert (!(head_old && contract_kept && out_write));
      queued_current_written_i : assert (!(head_current && !out_write));
      waiting_word_busy_i : assert ((waiting_write & ~write_busy_o) == '0);
      queue_in_step_i : assert (out_valid_o == head_queued);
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
`endif

endmodule

bind fn_dma_kv_align fn_dma_kv_align_squash_props u_fn_dma_kv_align_squash_props (
    .*,
    .meta_write   (meta_q.write),
    .combine_write(combine_q.beat.write),
    .out_write    (out_o.write)
);
