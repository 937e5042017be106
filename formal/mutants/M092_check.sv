// Checker for mutant M092, bound into fn_rot_mix: terms are issued only while a walk runs, and a
// running walk has cleared the term counter since the last reset, with a start or a clear.

module M092_check (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic start_i,
    input logic running_q,
    input logic issue
);

  logic started_q = 1'b0;
  logic cleared_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= 1'b0;
    end else if (clear_i || start_i) begin
      cleared_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      issue_while_running_i : assert (!issue || running_q);
      running_after_clear_i : assert (!running_q || cleared_q);
    end
  end

endmodule

bind fn_rot_mix M092_check u_M092_check (.*);
