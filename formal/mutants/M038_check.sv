// Checker for mutant M038, bound into fn_sched_decode: no instruction is in D2, where the window
// size is read, in the first three cycles after reset is released. The window registers are
// recomputed in every cycle, so after those three cycles they hold the clean values whatever the
// reset left in them.

module M038_check (
    input logic clk_i,
    input logic rst_ni,
    input logic d2_valid_q
);

  logic started_q = 1'b0;
  logic [1:0] since_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else if (since_q != 2'd3) begin
      since_q <= since_q + 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) no_decode_before_window_i : assert (!d2_valid_q || since_q == 2'd3);
  end

endmodule

bind fn_sched_decode M038_check u_M038_check (.*);
