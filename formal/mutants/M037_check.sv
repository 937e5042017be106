// Checker for mutant M037, bound into fn_sched_ctrl of the mutated tree: has_work_q, the one
// register the mutant changes, always equals what the clean line computes.

module M037_check
  import fn_pkg::*;
  import fn_sched_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input phase_e [NumCtx-1:0] phase_q,
    input logic   [NumCtx-1:0] queues_empty_i,
    input logic   [NumCtx-1:0] outstanding_empty_i,
    input logic   [NumCtx-1:0] has_work_q
);

  logic started_q = 1'b0;
  logic [NumCtx-1:0] clean_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        clean_q[c] <= phase_q[c] != PhaseIdle && phase_q[c] != PhaseDrain &&
            (!queues_empty_i[c] || !outstanding_empty_i[c]);
      end
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) has_work_as_clean_i : assert (has_work_q == clean_q);
  end

endmodule

bind fn_sched_ctrl M037_check u_M037_check (.*);
