// Checker for mutant M118, bound into fn_spec_tree: a level step is never offered in the cycle
// after one where level_d and level_q differ.

module M118_check
  import fn_spec_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic       [NodeW-1:0] level_d,
    input logic       [NodeW-1:0] level_q,
    input tree_plan_t             plan_o
);

  logic started_q = 1'b0;
  logic moved_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    moved_q   <= level_d != level_q;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni && moved_q) level_settled_i : assert (!plan_o.level_ready);
  end

endmodule

bind fn_spec_tree M118_check u_M118_check (.*);
