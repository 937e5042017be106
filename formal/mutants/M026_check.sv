// Checker for mutant M026, bound into fn_spec: when a history write is answered OKAY, the only
// time the generated count is taken from the commit record, record_d still holds record_q.

module M026_check
  import fn_spec_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        commit_apply,
    input commit_rec_t record_d,
    input commit_rec_t record_q
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni && commit_apply) record_held_i : assert (record_d.generated == record_q.generated);
  end

endmodule

bind fn_spec M026_check u_M026_check (.*);
