// Reset synchronizer: asserts asynchronously and deasserts on the clock after STAGES flops.
// run_o is a copy of the last stage in a flop of its own, an out-of-reset flag for logic that
// gates handshakes, so that the reset net itself feeds only reset pins and assertions.

`include "fn_assert.svh"

module fn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic run_o
);

  if (STAGES < 2) begin : g_bad_stages
    $error("fn_rst_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = chain_q[STAGES-1];

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= chain_q[STAGES-2];
    end
  end

  assign run_o = run_q;

  // Checks
  `FN_ASSERT(chain_fills_a, rst_no |-> chain_q == '1)
  `FN_ASSERT(released_stays_a, rst_no |=> rst_no)
  `FN_ASSERT(run_matches_a, run_o == rst_no)

endmodule
