// Counter matrix of one context, cnt[parent][child], with overflow detection

`include "fn_assert.svh"

module fn_sched_counters
  import fn_pkg::*;
  import fn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Issue of queue q takes one from cnt[p][q] for every p in its wait mask
    input logic        [NumQueues-1:0] issue_i,
    input queue_mask_t [NumQueues-1:0] issue_wait_i,

    // Completion of queue q adds one to cnt[q][c] for every c in its signal mask
    input logic        [NumQueues-1:0] complete_i,
    input queue_mask_t [NumQueues-1:0] complete_signal_i,

    output logic [NumQueues-1:0][NumQueues-1:0] nonzero_o,
    output logic                                all_zero_o,
    output logic [NumQueues-1:0]                overflow_o
);

  counter_t [NumQueues-1:0][NumQueues-1:0] count_d, count_q;
  logic [NumQueues-1:0] overflow;

  always_comb begin
    count_d  = count_q;
    overflow = '0;
    for (int p = 0; p < NumQueues; p++) begin
      for (int q = 0; q < NumQueues; q++) begin
        logic take, add;
        take = issue_i[q] && issue_wait_i[q][p];
        add  = complete_i[p] && complete_signal_i[p][q];
        if (add && !take) begin
          if (count_q[p][q] == '1) begin
            overflow[p] = 1'b1;
          end else begin
            count_d[p][q] = count_q[p][q] + 1'b1;
          end
        end else if (take && !add) begin
          count_d[p][q] = count_q[p][q] - 1'b1;
        end
      end
    end
    if (clear_i) begin
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_comb begin
    for (int p = 0; p < NumQueues; p++) begin
      for (int q = 0; q < NumQueues; q++) begin
        nonzero_o[p][q] = count_q[p][q] != '0;
      end
    end
  end

  assign all_zero_o = count_q == '0;
  assign overflow_o = overflow & ~{NumQueues{clear_i}};

  // Checks
  for (genvar p = 0; p < NumQueues; p++) begin : g_check
    for (genvar q = 0; q < NumQueues; q++) begin : g_pair
      `FN_ASSERT(no_underflow_a, issue_i[q] && issue_wait_i[q][p] |-> count_q[p][q] != '0)
    end
    `FN_ASSERT(no_self_wait_a, issue_i[p] |-> !issue_wait_i[p][p])
  end

endmodule
