// Exclusive grant and bounded wait of fn_arb_rr

`include "fn_assert.svh"

module fn_arb_rr_props #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_WIDTH = $clog2(N + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [          N-1:0] request_i,
    input logic                   accept_i,
    input logic [          N-1:0] grant_o,
    input logic [INDEX_WIDTH-1:0] grant_index_o
);

  // Grants accepted for others while a request waits
  logic [N-1:0][WAIT_WIDTH-1:0] passed_q;
  logic [N-1:0] served, passed_over, at_bound;

  for (genvar index = 0; index < N; index++) begin : g_wait
    assign served[index] = accept_i && grant_o[index];
    assign passed_over[index] = request_i[index] && accept_i && !grant_o[index];
    assign at_bound[index] = passed_q[index] == WAIT_WIDTH'(N - 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[index] <= '0;
      end else if (!request_i[index] || served[index]) begin
        passed_q[index] <= '0;
      end else if (passed_over[index]) begin
        passed_q[index] <= passed_q[index] + 1'b1;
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
    if (rst_ni) assume (!accept_i || request_i != '0);
  end

  // Proof form
  always_comb begin
    if (rst_ni) begin
      exclusive_i : assert ((grant_o & (grant_o - 1'b1)) == '0);
      grant_requested_i : assert ((grant_o & ~request_i) == '0);
      grant_when_requested_i : assert (request_i == '0 || grant_o != '0);
      index_matches_i : assert (grant_o == '0 || grant_o[grant_index_o]);
    end
  end

  for (genvar index = 0; index < N; index++) begin : g_bound
    always_comb begin
      if (rst_ni) begin
        within_bound_i : assert (!(request_i[index] && at_bound[index]) || grant_o[index]);
        count_in_range_i : assert (passed_q[index] <= WAIT_WIDTH'(N - 1));
      end
    end
  end
`else
  // Simulation form
  `FN_ASSERT(exclusive_a, grant_o != '0 |-> $onehot(grant_o))
  `FN_ASSERT(grant_requested_a, grant_o != '0 |-> (grant_o & request_i) == grant_o)
  `FN_ASSERT(grant_when_requested_a, request_i != '0 |-> grant_o != '0)
  `FN_ASSERT(index_matches_a, grant_o != '0 |-> grant_o[grant_index_o])
  for (genvar index = 0; index < N; index++) begin : g_bound
    `FN_ASSERT(within_bound_a, request_i[index] && at_bound[index] |-> grant_o[index])
    `FN_ASSERT(count_in_range_a, passed_over[index] |-> !at_bound[index])
  end
`endif

endmodule

bind fn_arb_rr fn_arb_rr_props #(.N(N)) u_fn_arb_rr_props (.*);
