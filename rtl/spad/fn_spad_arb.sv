// Arbiter of one scratchpad bank: the lowest FIXED lanes win in that order, and the others
// share what is left round robin. It grants as fn_arb_rr does, but finds the next request with
// prefix ORs of logarithmic depth instead of a subtraction, because the grant sits between the
// request stage and the macro pins of every bank.

`include "fn_assert.svh"

module fn_spad_arb #(
    parameter int unsigned N = 21,
    parameter int unsigned FIXED = 0,
    localparam int unsigned M = N - FIXED
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] request_i,
    output logic [N-1:0] grant_o
);

  // Bit i of the result is set when some bit below i is set, in log2(M) levels of ORs
  function automatic logic [M-1:0] any_below(logic [M-1:0] value);
    logic [M-1:0] result;
    result = value << 1;
    for (int shift = 1; shift < M; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // Round robin over the upper lanes: the mask holds the lanes at or above the one after the
  // last grant, and the lowest request in the mask wins, or else the lowest request of all
  logic [M-1:0] shared, masked, grant_masked, grant_all, shared_grant;
  logic [M-1:0] mask_d, mask_q;
  logic fixed_request, take_shared;

  assign shared = request_i[N-1:FIXED];
  assign masked = shared & mask_q;
  assign grant_masked = masked & ~any_below(masked);
  assign grant_all = shared & ~any_below(shared);
  assign shared_grant = (masked != '0) ? grant_masked : grant_all;

  if (FIXED > 0) begin : g_fixed
    logic [FIXED-1:0] fixed_grant;

    assign fixed_request = request_i[FIXED-1:0] != '0;
    always_comb begin
      fixed_grant = '0;
      for (int lane = FIXED - 1; lane >= 0; lane--) begin
        if (request_i[lane]) fixed_grant = FIXED'(1) << lane;
      end
    end
    assign grant_o = fixed_request ? {{M{1'b0}}, fixed_grant} : {shared_grant, {FIXED{1'b0}}};
  end else begin : g_shared
    assign fixed_request = 1'b0;
    assign grant_o = shared_grant;
  end

  // The pointer moves past a shared grant only
  assign take_shared = !fixed_request && shared != '0;
  assign mask_d = take_shared ? any_below(shared_grant) : mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  // Checks
  `FN_ASSERT_ONEHOT0(grant_onehot_a, grant_o)
  `FN_ASSERT(grant_requested_a, (grant_o & ~request_i) == '0)
  `FN_ASSERT(grant_when_requested_a, request_i != '0 |-> grant_o != '0)
  `FN_ASSERT_KNOWN(request_known_a, request_i)

endmodule
