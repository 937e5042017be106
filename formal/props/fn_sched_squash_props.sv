// Squash properties of the scheduler

`include "fn_assert.svh"

module fn_sched_squash_props
  import fn_pkg::*;
  import fn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   [NumCtx-1:0] launch_taken,
    input logic   [NumCtx-1:0] squash_take,
    input logic   [NumCtx-1:0] kill,
    input logic   [NumCtx-1:0] squash_done_o,
    input epoch_t [NumCtx-1:0] epoch_o,
    input logic   [NumCtx-1:0] dma_wr_busy_i,
    input logic   [NumCtx-1:0] engine_busy_i,

    input logic [NumCtx-1:0] ld_cmd_valid_o,
    input logic [NumCtx-1:0] st_cmd_valid_o,
    input logic [NumCtx-1:0] dwl_cmd_valid_o,
    input logic [NumCmpEngines-1:0] cmp_cmd_valid_o,
    input cmd_t [NumCmpEngines-1:0] cmp_cmd_o,

    input logic [NumCtx-1:0] ld_cpl_valid_i,
    input cpl_t [NumCtx-1:0] ld_cpl_i,
    input logic [NumCtx-1:0] st_cpl_valid_i,
    input cpl_t [NumCtx-1:0] st_cpl_i,
    input logic [NumCtx-1:0] dwl_cpl_valid_i,
    input cpl_t [NumCtx-1:0] dwl_cpl_i,
    input logic [NumCmpEngines-1:0] cmp_cpl_valid_i,
    input cpl_t [NumCmpEngines-1:0] cmp_cpl_i,

    input logic     [NumCtx-1:0][NumQueues-1:0]                issue,
    input entry_t   [NumCtx-1:0][NumQueues-1:0]                head,
    input logic     [NumCtx-1:0][NumQueues-1:0]                complete,
    input logic     [NumCtx-1:0]                               counters_zero,
    input logic     [NumCtx-1:0]                               overflow,
    input counter_t [NumCtx-1:0][NumQueues-1:0][NumQueues-1:0] count,
    input phase_e   [NumCtx-1:0]                               phase,
    input logic     [NumCtx-1:0]                               fault_pending,
    input fault_t   [NumCtx-1:0]                               fault_record
);

  // Squash window of each context: from the cycle after a squash or abort starts (kill) up to and
  // including the cycle of its squash done. A squash starts in the cycle it is taken.
  logic [NumCtx-1:0] squashing_q, drained_q, overflow_q, overflow_run_q;
  logic [NumCtx-1:0] presents;
  logic [NumCtx-1:0][NumQueues-1:0] cpl_valid_q;
  epoch_t [NumCtx-1:0][NumQueues-1:0] cpl_epoch_q;
  logic [NumCmpEngines-1:0] engine_valid_q;
  cpl_t [NumCmpEngines-1:0] engine_q;
  logic [NumCtx-1:0][NumQueues-1:0] current;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      presents[c] = ld_cmd_valid_o[c] || st_cmd_valid_o[c] || dwl_cmd_valid_o[c];
      for (int e = 0; e < NumCmpEngines; e++) begin
        if (cmp_cmd_valid_o[e] && cmp_cmd_o[e].ctx == ctx_t'(c)) presents[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squashing_q <= '0;
      drained_q <= '0;
      overflow_q <= '0;
      overflow_run_q <= '0;
      cpl_valid_q <= '0;
      engine_valid_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        squashing_q[c] <= kill[c] || (squashing_q[c] && !squash_done_o[c]);
        drained_q[c] <= !dma_wr_busy_i[c] && !engine_busy_i[c];
        overflow_q[c] <= overflow[c];
        overflow_run_q[c] <= overflow_q[c] && phase[c] == PhaseRun;
        cpl_valid_q[c][QueueLd] <= ld_cpl_valid_i[c];
        cpl_valid_q[c][QueueSt] <= st_cpl_valid_i[c];
        cpl_valid_q[c][QueueDwl] <= dwl_cpl_valid_i[c];
        cpl_valid_q[c][QueueCmp] <= 1'b0;
      end
      engine_valid_q <= cmp_cpl_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      cpl_epoch_q[c][QueueLd]  <= ld_cpl_i[c].epoch;
      cpl_epoch_q[c][QueueSt]  <= st_cpl_i[c].epoch;
      cpl_epoch_q[c][QueueDwl] <= dwl_cpl_i[c].epoch;
      cpl_epoch_q[c][QueueCmp] <= '0;
    end
    engine_q <= cmp_cpl_i;
  end

  // Completions taken last cycle that carry the context's epoch now
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      for (int q = 0; q < NumQueues; q++) begin
        current[c][q] = cpl_valid_q[c][q] && cpl_epoch_q[c][q] == epoch_o[c];
      end
      current[c][QueueCmp] = 1'b0;
      for (int e = 0; e < NumCmpEngines; e++) begin
        if (engine_valid_q[e] && engine_q[e].ctx == ctx_t'(c) && engine_q[e].epoch == epoch_o[c])
          current[c][QueueCmp] = 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Proof form
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    always_comb begin
      if (rst_ni) begin
        squash_starts_at_once_i : assert (!squash_take[c] || kill[c]);
        no_issue_while_squashing_i : assert (!(squashing_q[c] && presents[c]));
        no_completion_while_squashing_i : assert (!(squashing_q[c] && complete[c] != '0));
        no_launch_while_squashing_i :
        assert (!(squashing_q[c] && !squash_done_o[c] && launch_taken[c]));
        done_when_drained_i : assert (!squash_done_o[c] || drained_q[c]);
        done_counters_clear_i : assert (!squash_done_o[c] || counters_zero[c]);
        done_only_when_squashing_i : assert (!squash_done_o[c] || squashing_q[c]);
        completion_current_i : assert ((complete[c] & ~current[c]) == '0);
        overflow_recorded_i :
        assert (!overflow_run_q[c] || (fault_pending[c]
                                       && fault_record[c].cause == FaultCounterOverflow));
      end
    end
    for (genvar p = 0; p < NumQueues; p++) begin : g_parent
      for (genvar q = 0; q < NumQueues; q++) begin : g_child
        always_comb begin
          if (rst_ni) begin
            no_underflow_i :
            assert (!(issue[c][q] && head[c][q].wait_mask[p]) || count[c][p][q] != '0);
          end
        end
      end
    end
  end
`else
  // Simulation form
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    `FN_ASSERT(squash_starts_at_once_a, squash_take[c] |-> kill[c])
    `FN_ASSERT(no_issue_while_squashing_a, squashing_q[c] |-> !presents[c])
    `FN_ASSERT(no_completion_while_squashing_a, squashing_q[c] |-> complete[c] == '0)
    `FN_ASSERT(no_launch_while_squashing_a,
               squashing_q[c] && !squash_done_o[c] |-> !launch_taken[c])
    `FN_ASSERT(done_when_drained_a,
               squash_done_o[c] |-> $past(!dma_wr_busy_i[c] && !engine_busy_i[c]))
    `FN_ASSERT(done_counters_clear_a, squash_done_o[c] |-> counters_zero[c])
    `FN_ASSERT(done_only_when_squashing_a, squash_done_o[c] |-> squashing_q[c])
    `FN_ASSERT(completion_current_a, complete[c] != '0 |-> (complete[c] & ~current[c]) == '0)
    `FN_ASSERT(overflow_recorded_a,
               overflow[c] ##1 phase[c] == PhaseRun |=>
               fault_pending[c] && fault_record[c].cause == FaultCounterOverflow)
    for (genvar p = 0; p < NumQueues; p++) begin : g_parent
      for (genvar q = 0; q < NumQueues; q++) begin : g_child
        `FN_ASSERT(no_underflow_a, issue[c][q] && head[c][q].wait_mask[p] |-> count[c][p][q] != '0)
      end
    end
  end
`endif

endmodule

bind fn_sched fn_sched_squash_props u_fn_sched_squash_props (
    .*,
    .squash_take(u_ctrl.squash_take),
    .count({g_ctx[1].u_counters.count_q, g_ctx[0].u_counters.count_q}),
    .phase(u_ctrl.phase_q),
    .fault_pending(u_ctrl.fault_pending_q),
    .fault_record(u_ctrl.fault_record_q)
);
