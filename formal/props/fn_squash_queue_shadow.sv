// Shadow of a queue of DMA words for the squash properties of the read side

module fn_squash_queue_shadow
  import fn_pkg::*;
  import fn_dma_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned POINTER_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1),
    localparam int unsigned ENTRY_WIDTH = $bits(epoch_t) + $bits(lane_beat_t)
) (
    input logic clk_i,
    input logic rst_ni,

    input epoch_t [NumCtx-1:0] epoch_i,
    input logic   [NumCtx-1:0] abort_i,

    input logic push_i,
    input logic push_write_i,
    input logic push_old_i,
    input ctx_t push_ctx_i,
    input logic pop_i,

    // Old words to be written that wait outside the queue, such as in a pipeline ahead of it
    input logic [NumCtx-1:0] outside_old_i,

    output logic [NumCtx-1:0] touched_o,
    output logic [NumCtx-1:0] queued_write_o,
    output logic              contract_kept_o,
    output logic              head_valid_o,
    output logic              head_old_o,
    output logic              head_current_o,

    // The queue that is shadowed, with its count of words to be written per context
    input logic [POINTER_WIDTH-1:0] queue_read_pointer_i,
    input logic [POINTER_WIDTH-1:0] queue_write_pointer_i,
    input logic [COUNT_WIDTH-1:0] queue_count_i,
    input logic [ENTRY_WIDTH-1:0] queue_storage_i[DEPTH],
    input logic [NumCtx-1:0][COUNT_WIDTH-1:0] queue_write_count_i,

    // Mirror of that queue and epochs, for the invariants of the proofs
    output logic                pointers_mirrored_o,
    output logic                occupancy_mirrored_o,
    output logic                entries_mirrored_o,
    output logic                count_mirrored_o,
    output epoch_t [NumCtx-1:0] epoch_last_o,
    output logic                epoch_seen_o,
    output logic                contract_was_kept_o
);

  logic [DEPTH-1:0] queued_q, queued_write_q, queued_old_q;
  ctx_t [DEPTH-1:0] queued_ctx_q;
  logic [POINTER_WIDTH-1:0] queue_in_q, queue_out_q;
  epoch_t [NumCtx-1:0] epoch_last_q;
  logic epoch_seen_q, contract_kept_q;
  logic [NumCtx-1:0] aborted_waiting;

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      touched_o[ctx] = abort_i[ctx] || (epoch_seen_q && epoch_i[ctx] != epoch_last_q[ctx]);
    end
    queued_write_o  = '0;
    aborted_waiting = outside_old_i;
    for (int index = 0; index < DEPTH; index++) begin
      if (queued_q[index] && queued_write_q[index]) begin
        queued_write_o[queued_ctx_q[index]] = 1'b1;
        if (queued_old_q[index]) aborted_waiting[queued_ctx_q[index]] = 1'b1;
      end
    end
  end

  // Scheduler contract
  always_comb begin
    contract_kept_o = contract_kept_q;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (epoch_seen_q && abort_i[ctx] != (epoch_i[ctx] != epoch_last_q[ctx])) begin
        contract_kept_o = 1'b0;
      end
      if (abort_i[ctx] && aborted_waiting[ctx]) contract_kept_o = 1'b0;
    end
  end

  assign head_valid_o = queued_q[queue_out_q];
  assign head_old_o = pop_i && queued_write_q[queue_out_q] &&
      (queued_old_q[queue_out_q] || touched_o[queued_ctx_q[queue_out_q]]);
  assign head_current_o = pop_i && queued_write_q[queue_out_q] && !queued_old_q[queue_out_q] &&
      !touched_o[queued_ctx_q[queue_out_q]];

  assign epoch_last_o = epoch_last_q;
  assign epoch_seen_o = epoch_seen_q;
  assign contract_was_kept_o = contract_kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      queued_write_q <= '0;
      queued_old_q <= '0;
      queued_ctx_q <= '0;
      queue_in_q <= '0;
      queue_out_q <= '0;
      epoch_seen_q <= 1'b0;
      contract_kept_q <= 1'b1;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        if (queued_q[index] && touched_o[queued_ctx_q[index]]) queued_old_q[index] <= 1'b1;
      end
      if (pop_i) begin
        queued_q[queue_out_q] <= 1'b0;
        queue_out_q <= queue_out_q + 1'b1;
      end
      if (push_i) begin
        queued_q[queue_in_q] <= 1'b1;
        queued_write_q[queue_in_q] <= push_write_i;
        queued_old_q[queue_in_q] <= push_old_i;
        queued_ctx_q[queue_in_q] <= push_ctx_i;
        queue_in_q <= queue_in_q + 1'b1;
      end
      epoch_seen_q <= 1'b1;
      contract_kept_q <= contract_kept_o;
    end
  end

  always_ff @(posedge clk_i) begin
    epoch_last_q <= epoch_i;
  end

  // Mirror of the queue
  // A word to be written has the epoch of the cycle before unless it is old. An old one differs
  // from it for as long as the scheduler keeps its contract, which is what carries the proofs past
  // the queue depth.
  typedef struct packed {
    epoch_t epoch;
    lane_beat_t beat;
  } queue_entry_t;

  queue_entry_t [DEPTH-1:0] queue_entry;
  logic [DEPTH-1:0] entry_in_queue, entry_mirrored;
  logic [NumCtx-1:0] ctx_count_mirrored;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      queue_entry[index] = queue_storage_i[index];
      entry_in_queue[index] =
          32'(POINTER_WIDTH'(index - queue_read_pointer_i)) < 32'(queue_count_i);
      entry_mirrored[index] = !queued_q[index] ||
          (queue_entry[index].beat.write == queued_write_q[index] &&
           queue_entry[index].beat.ctx == queued_ctx_q[index] &&
           (!queued_write_q[index] ||
            (queued_old_q[index] ?
                 (!contract_kept_q ||
                  queue_entry[index].epoch != epoch_last_q[queued_ctx_q[index]]) :
                 queue_entry[index].epoch == epoch_last_q[queued_ctx_q[index]])));
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      int unsigned tally;
      tally = 0;
      for (int index = 0; index < DEPTH; index++) begin
        if (queued_q[index] && queued_write_q[index] && queued_ctx_q[index] == ctx_t'(ctx)) tally++;
      end
      ctx_count_mirrored[ctx] = 32'(queue_write_count_i[ctx]) == tally;
    end
  end

  assign pointers_mirrored_o = queue_in_q == queue_write_pointer_i &&
      queue_out_q == queue_read_pointer_i;
  assign occupancy_mirrored_o = queued_q == entry_in_queue;
  assign entries_mirrored_o = &entry_mirrored;
  assign count_mirrored_o = &ctx_count_mirrored;

endmodule
