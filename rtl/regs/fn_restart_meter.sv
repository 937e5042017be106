// Restart latency of a context after a squash or abort, for LAST_RESTART

`include "fn_assert.svh"

module fn_restart_meter
  import fn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumCtx-1:0] abort_i,
    input logic [NumCtx-1:0] write_response_i,
    input logic [NumCtx-1:0] squash_done_i,
    input logic [NumCtx-1:0] first_issue_i,

    output logic        restart_valid_o,
    output logic [15:0] restart_cycles_o
);

  localparam logic [15:0] CountMax = '1;

  logic [NumCtx-1:0] armed_d, armed_q;
  logic [NumCtx-1:0] draining_d, draining_q;
  logic [NumCtx-1:0][15:0] count_d, count_q;
  logic restart_valid_d, restart_valid_q;
  logic [15:0] restart_cycles_d, restart_cycles_q;

  // Count from the abort or the last write response to the first issue. The count starts again
  // at each write response of the context until squash done, so it runs from the later of the
  // abort and the last write response of the squashed step.
  always_comb begin
    armed_d = armed_q;
    draining_d = draining_q;
    count_d = count_q;
    restart_valid_d = 1'b0;
    restart_cycles_d = restart_cycles_q;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (armed_q[ctx] && count_q[ctx] != CountMax) begin
        count_d[ctx] = count_q[ctx] + 16'd1;
      end
      if (armed_q[ctx] && first_issue_i[ctx]) begin
        armed_d[ctx] = 1'b0;
        restart_valid_d = 1'b1;
        restart_cycles_d = count_q[ctx];
      end
      if (squash_done_i[ctx]) begin
        draining_d[ctx] = 1'b0;
      end
      if (draining_q[ctx] && write_response_i[ctx]) begin
        count_d[ctx] = 16'd1;
      end
      if (abort_i[ctx]) begin
        armed_d[ctx] = 1'b1;
        draining_d[ctx] = 1'b1;
        count_d[ctx] = 16'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      draining_q <= '0;
      count_q <= '0;
      restart_valid_q <= 1'b0;
      restart_cycles_q <= '0;
    end else begin
      armed_q <= armed_d;
      draining_q <= draining_d;
      count_q <= count_d;
      restart_valid_q <= restart_valid_d;
      restart_cycles_q <= restart_cycles_d;
    end
  end

  assign restart_valid_o  = restart_valid_q;
  assign restart_cycles_o = restart_cycles_q;

  `FN_ASSERT_KNOWN(a_valid_known, restart_valid_o)
  `FN_ASSERT_KNOWN(a_cycles_known, restart_cycles_o)
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_check
    `FN_ASSERT(a_no_issue_while_draining, draining_q[ctx] |-> !first_issue_i[ctx])
  end

endmodule
