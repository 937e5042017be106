// Round-robin arbiter with a one-hot grant.
// The priority is a one-hot mask that points one past the last accepted grant. The request
// vector is doubled and the lowest request at or above the priority is found with one
// subtraction, so the grant is a single carry chain for any N.

`include "fn_assert.svh"

module fn_arb_rr #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [          N-1:0] request_i,
    input  logic                   accept_i,
    output logic [          N-1:0] grant_o,
    output logic [INDEX_WIDTH-1:0] grant_index_o
);

  logic [N-1:0] priority_d, priority_q;
  logic [2*N-1:0] double_request, double_grant;

  // Grant search
  assign double_request = {request_i, request_i};
  assign double_grant = double_request & ~(double_request -{{N{1'b0}}, priority_q});
  assign grant_o = double_grant[N-1:0] | double_grant[2*N-1:N];

  always_comb begin
    grant_index_o = '0;
    for (int index = 0; index < N; index++) begin
      if (grant_o[index]) begin
        grant_index_o |= INDEX_WIDTH'(index);
      end
    end
  end

  // Priority rotates past the accepted grant
  if (N > 1) begin : g_rotate
    assign priority_d = (accept_i && request_i != '0) ? {grant_o[N-2:0], grant_o[N-1]} : priority_q;
  end else begin : g_single
    assign priority_d = priority_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= N'(1);
    end else begin
      priority_q <= priority_d;
    end
  end

  // Checks
  `FN_ASSERT(priority_onehot_a, $onehot(priority_q))
  `FN_ASSERT_ONEHOT0(grant_onehot_a, grant_o)
  `FN_ASSERT(grant_requested_a, (grant_o & ~request_i) == '0)
  `FN_ASSERT(grant_when_requested_a, request_i != '0 |-> grant_o != '0)
  `FN_ASSERT(accept_needs_grant_a, accept_i |-> grant_o != '0)
  `FN_ASSERT_KNOWN(request_known_a, request_i)
  `FN_ASSERT_KNOWN(accept_known_a, accept_i)

endmodule
