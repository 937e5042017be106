// END and squash done of each context for the host's drain reads, bound into the scheduler

module fn_sched_drain_events
  import fn_pkg::*;
  import fn_host_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             end_valid_o,
    input ctx_t                             end_ctx_o,
    input logic [NumCtx-1:0]                squash_done_o,
    input logic [NumCtx-1:0][NumQueues-1:0] queue_empty
);

  longint unsigned cycle = 0;

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      drain_events.delete();
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if ((end_valid_o && end_ctx_o == ctx_t'(c)) || squash_done_o[c]) begin
          post_drain_event(c, squash_done_o[c], cycle);
        end
        if (queue_empty[c] != '1) drain_queued[c] = 1'b1;
      end
    end
  end

  final drain_report();

endmodule

bind fn_sched fn_sched_drain_events u_fn_sched_drain_events (.*);
