// Completion side of both contexts. Completions are registered on arrival and checked against the
// context's epoch a cycle later, so one in flight across an abort is dropped. Each queue keeps the
// signal masks of its issued instructions in issue order, and a completion takes the oldest one,
// because every engine completes a context's instructions in order.

`include "fn_assert.svh"

module fn_sched_complete
  import fn_pkg::*;
  import fn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   [NumCtx-1:0] flush_i,
    input epoch_t [NumCtx-1:0] epoch_i,

    input logic         [NumCtx-1:0][NumQueues-1:0] issue_i,
    input outstanding_t [NumCtx-1:0][NumQueues-1:0] issue_entry_i,

    input logic [NumCtx-1:0] ld_cpl_valid_i,
    input cpl_t [NumCtx-1:0] ld_cpl_i,
    input logic [NumCtx-1:0] st_cpl_valid_i,
    input cpl_t [NumCtx-1:0] st_cpl_i,
    input logic [NumCtx-1:0] dwl_cpl_valid_i,
    input cpl_t [NumCtx-1:0] dwl_cpl_i,
    input logic [NumCmpEngines-1:0] cmp_cpl_valid_i,
    input cpl_t [NumCmpEngines-1:0] cmp_cpl_i,

    output logic         [NumCtx-1:0][NumQueues-1:0] complete_o,
    output outstanding_t [NumCtx-1:0][NumQueues-1:0] complete_entry_o,

    output logic [NumCtx-1:0][NumQueues-1:0] outstanding_full_o,
    output logic [NumCtx-1:0]                outstanding_empty_o,
    output logic [NumCtx-1:0]                cmp_idle_o,
    output logic [NumCtx-1:0]                accepted_o
);

  localparam int unsigned PointerW = $clog2(OutstandingDepth);
  localparam int unsigned CountW = $clog2(OutstandingDepth + 1);

  // Input registers
  logic [NumCtx-1:0][NumQueues-1:0] direct_valid_q;
  cpl_t [NumCtx-1:0][NumQueues-1:0] direct_q;
  logic [NumCmpEngines-1:0] engine_valid_q;
  cpl_t [NumCmpEngines-1:0] engine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_valid_q <= '0;
      engine_valid_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        direct_valid_q[c][QueueLd]  <= ld_cpl_valid_i[c];
        direct_valid_q[c][QueueDwl] <= dwl_cpl_valid_i[c];
        direct_valid_q[c][QueueSt]  <= st_cpl_valid_i[c];
        direct_valid_q[c][QueueCmp] <= 1'b0;
      end
      engine_valid_q <= cmp_cpl_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      direct_q[c][QueueLd]  <= ld_cpl_i[c];
      direct_q[c][QueueDwl] <= dwl_cpl_i[c];
      direct_q[c][QueueSt]  <= st_cpl_i[c];
      direct_q[c][QueueCmp] <= '0;
    end
    engine_q <= cmp_cpl_i;
  end

  // Completions of the current epoch
  logic [NumCtx-1:0][NumQueues-1:0] arrived;
  logic [NumCtx-1:0][NumCmpEngines-1:0] engine_match;

  for (genvar c = 0; c < NumCtx; c++) begin : g_arrive
    for (genvar e = 0; e < NumCmpEngines; e++) begin : g_engine
      assign engine_match[c][e] = engine_valid_q[e] && engine_q[e].ctx == ctx_t'(c) &&
          engine_q[e].epoch == epoch_i[c];
    end
    for (genvar q = 0; q < NumQueues; q++) begin : g_queue
      if (q == QueueCmp) begin : g_cmp
        assign arrived[c][q] = engine_match[c] != '0;
      end else begin : g_direct
        assign arrived[c][q] = direct_valid_q[c][q] && direct_q[c][q].epoch == epoch_i[c];
        `FN_ASSERT(direct_ctx_a, direct_valid_q[c][q] |-> direct_q[c][q].ctx == ctx_t'(c))
      end
    end
    `FN_ASSERT_ONEHOT0(one_cmp_completion_a, engine_match[c])
  end

  // Outstanding instructions per queue
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic [NumQueues-1:0] empty;
    for (genvar q = 0; q < NumQueues; q++) begin : g_queue
      outstanding_t storage_q[OutstandingDepth];
      logic [PointerW-1:0] write_pointer_q, read_pointer_q;
      logic [CountW-1:0] count_q;
      logic push, pop;

      assign push = issue_i[c][q];
      assign pop = arrived[c][q] && count_q != '0;
      assign empty[q] = count_q == '0;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          write_pointer_q <= '0;
          read_pointer_q <= '0;
          count_q <= '0;
        end else if (flush_i[c]) begin
          write_pointer_q <= '0;
          read_pointer_q <= '0;
          count_q <= '0;
        end else begin
          if (push) begin
            write_pointer_q <= write_pointer_q + 1'b1;
          end
          if (pop) begin
            read_pointer_q <= read_pointer_q + 1'b1;
          end
          count_q <= count_q + CountW'(push) - CountW'(pop);
        end
      end

      always_ff @(posedge clk_i) begin
        if (push) begin
          storage_q[write_pointer_q] <= issue_entry_i[c][q];
        end
      end

      assign complete_o[c][q] = pop && !flush_i[c];
      assign complete_entry_o[c][q] = storage_q[read_pointer_q];
      assign outstanding_full_o[c][q] = count_q == CountW'(OutstandingDepth);

      `FN_ASSERT(completion_expected_a, arrived[c][q] |-> count_q != '0)
      `FN_ASSERT(no_push_when_full_a, push |-> count_q != CountW'(OutstandingDepth))
    end

    assign outstanding_empty_o[c] = empty == '1;
    assign cmp_idle_o[c] = empty[QueueCmp];
    assign accepted_o[c] = complete_o[c] != '0;
  end

endmodule
