// Count per context of the words between their push and their pop

`include "fn_assert.svh"

module fn_dma_ctx_count
  import fn_pkg::*;
#(
    parameter int unsigned PORTS = 1,
    // Most words one context can have in flight
    parameter int unsigned MAX = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(MAX + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [PORTS-1:0] push_i,
    input ctx_t [PORTS-1:0] push_ctx_i,
    input logic [PORTS-1:0] pop_i,
    input ctx_t [PORTS-1:0] pop_ctx_i,

    output logic [NumCtx-1:0] busy_o
);

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
    logic [COUNT_WIDTH-1:0] count_d, count_q;
    int unsigned pushes, pops;

    always_comb begin
      count_d = count_q;
      pushes  = 0;
      pops    = 0;
      for (int port = 0; port < PORTS; port++) begin
        if (push_i[port] && push_ctx_i[port] == ctx_t'(ctx)) begin
          count_d = count_d + 1'b1;
          pushes++;
        end
        if (pop_i[port] && pop_ctx_i[port] == ctx_t'(ctx)) begin
          count_d = count_d - 1'b1;
          pops++;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_d;
      end
    end

    assign busy_o[ctx] = count_q != '0;

    // Checks
    `FN_ASSERT(never_below_zero_a, 32'(count_q) + pushes >= pops)
    `FN_ASSERT(never_past_max_a, 32'(count_q) + pushes <= MAX + pops)
  end

endmodule
