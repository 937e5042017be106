// Checker for mutant M089, bound into fn_sched_fetch: the open loops are read only with an
// instruction in D1, and then a step start has cleared them since the last reset.

module M089_check (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic d1_valid_q
);

  logic started_q = 1'b0;
  logic cleared_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= 1'b0;
    end else if (start_i) begin
      cleared_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) decode_after_start_i : assert (!d1_valid_q || cleared_q);
  end

endmodule

bind fn_sched_fetch M089_check u_M089_check (.*);
