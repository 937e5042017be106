// Update rules of the scheduler's counter matrix, checked against the previous cycle

`include "fn_assert.svh"

module fn_sched_counters_props
  import fn_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       clear_i,
    input logic        [NumQueues-1:0]                issue_i,
    input queue_mask_t [NumQueues-1:0]                issue_wait_i,
    input logic        [NumQueues-1:0]                complete_i,
    input queue_mask_t [NumQueues-1:0]                complete_signal_i,
    input logic        [NumQueues-1:0][NumQueues-1:0] nonzero_o,
    input logic                                       all_zero_o,
    input logic        [NumQueues-1:0]                overflow_o,
    input counter_t    [NumQueues-1:0][NumQueues-1:0] count_q
);

  // Previous cycle
  logic [NumQueues-1:0][NumQueues-1:0] take, add, take_q, add_q;
  logic [NumQueues-1:0][NumQueues-1:0] wraps, wraps_q;
  logic [NumQueues-1:0] any_wrap;
  counter_t [NumQueues-1:0][NumQueues-1:0] before_q;
  logic live_q, clear_q;

  always_comb begin
    for (int p = 0; p < NumQueues; p++) begin
      for (int q = 0; q < NumQueues; q++) begin
        take[p][q]  = issue_i[q] && issue_wait_i[q][p];
        add[p][q]   = complete_i[p] && complete_signal_i[p][q];
        wraps[p][q] = add[p][q] && !take[p][q] && count_q[p][q] == '1;
      end
      any_wrap[p] = wraps[p] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    take_q   <= take;
    add_q    <= add;
    wraps_q  <= wraps;
    before_q <= count_q;
    clear_q  <= clear_i;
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
  for (genvar p = 0; p < NumQueues; p++) begin : g_producer
    always_comb begin
      if (rst_ni) begin
        overflow_flagged_i : assert (!any_wrap[p] || clear_i || overflow_o[p]);
        overflow_only_on_wrap_i : assert (!overflow_o[p] || any_wrap[p]);
      end
    end

    for (genvar q = 0; q < NumQueues; q++) begin : g_consumer
      always_comb begin
        if (rst_ni && live_q) begin
          cleared_i : assert (!clear_q || count_q[p][q] == '0);
          completion_adds_i :
          assert (clear_q || !add_q[p][q] || take_q[p][q] || wraps_q[p][q]
                  || count_q[p][q] == before_q[p][q] + 1'b1);
          issue_takes_i :
          assert (clear_q || !take_q[p][q] || add_q[p][q]
                  || count_q[p][q] == before_q[p][q] - 1'b1);
          meet_holds_i :
          assert (clear_q || (add_q[p][q] != take_q[p][q]) || wraps_q[p][q]
                  || count_q[p][q] == before_q[p][q]);
          wrap_holds_i : assert (clear_q || !wraps_q[p][q] || count_q[p][q] == before_q[p][q]);
        end
        if (rst_ni) begin
          nonzero_matches_i : assert (nonzero_o[p][q] == (count_q[p][q] != '0));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      all_zero_matches_i : assert (all_zero_o == (count_q == '0));
    end
  end
`else
  // Simulation form
  for (genvar p = 0; p < NumQueues; p++) begin : g_producer
    `FN_ASSERT(overflow_flagged_a, any_wrap[p] && !clear_i |-> overflow_o[p])
    `FN_ASSERT(overflow_only_on_wrap_a, overflow_o[p] |-> any_wrap[p])
    for (genvar q = 0; q < NumQueues; q++) begin : g_consumer
      `FN_ASSERT(cleared_a, clear_i |=> count_q[p][q] == '0)
      `FN_ASSERT(completion_adds_a,
                 add[p][q] && !take[p][q] && !wraps[p][q] && !clear_i |=> count_q[p][q] == $past(
                     count_q[p][q]
                 ) + 1'b1)
      `FN_ASSERT(
          issue_takes_a,
          take[p][q] && !add[p][q] && !clear_i |=> count_q[p][q] == $past(count_q[p][q]) - 1'b1)
      `FN_ASSERT(meet_holds_a,
                 (add[p][q] == take[p][q] || wraps[p][q]) && !clear_i |=> $stable(count_q[p][q]))
      `FN_ASSERT(nonzero_matches_a, nonzero_o[p][q] |-> count_q[p][q] != '0)
      `FN_ASSERT(zero_matches_a, !nonzero_o[p][q] |-> count_q[p][q] == '0)
    end
  end
  `FN_ASSERT(all_zero_matches_a, all_zero_o |-> count_q == '0)
`endif

endmodule

bind fn_sched_counters fn_sched_counters_props u_fn_sched_counters_props (.*);
