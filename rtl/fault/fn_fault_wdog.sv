// Watchdog of one context: counts stalled cycles and flags when the count reaches the limit.

`include "fn_assert.svh"

module fn_fault_wdog
  import fn_fault_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             has_work_i,
    input  logic             progress_i,
    input  logic             hold_i,
    input  logic [WdogW-1:0] limit_i,
    output logic             expire_o
);

  logic enabled;
  logic stall;
  logic [WdogW-1:0] count_q, count_d;
  logic expire_q, expire_d;

  assign enabled = limit_i != '0;
  assign stall = has_work_i && !progress_i && !hold_i && enabled;
  assign count_d = stall ? count_q + WdogW'(1) : '0;

  // The compare reads the registered count, so the flag trails the count by one cycle.
  // We use >= rather than == so that a limit lowered below a running count still fires.
  assign expire_d = enabled && !hold_i && count_q >= limit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      expire_q <= 1'b0;
    end else begin
      count_q  <= count_d;
      expire_q <= expire_d;
    end
  end

  assign expire_o = expire_q;

  // Assertions
  `FN_ASSERT(a_count_clears_on_hold, $past(hold_i) |-> count_q == '0)
  `FN_ASSERT(a_count_clears_on_progress, $past(progress_i) |-> count_q == '0)
  `FN_ASSERT_KNOWN(a_expire_known, expire_o)
  `FN_COVER(c_expire, expire_o)

endmodule
