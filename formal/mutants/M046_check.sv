// Checker for mutant M046, bound into fn_spec_argmax: the HANDOFF epoch is read only while a
// HANDOFF is pending, and a pending HANDOFF has loaded the epoch register since the last reset.

module M046_check (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    input logic cmd_ready_o,
    input logic pending_q
);

  logic started_q = 1'b0;
  logic loaded_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) pending_after_load_i : assert (!pending_q || loaded_q);
  end

endmodule

bind fn_spec_argmax M046_check u_M046_check (.*);
