// Checker for mutant M060, bound into fn_vqdec_books: the codebook writer's word counter is read
// only while the writer is active, and an active writer has loaded the counter since the last
// reset, with a read or a flush.

module M060_check (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic read,
    input logic active_q
);

  logic started_q = 1'b0;
  logic loaded_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (flush_i || read) begin
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) active_after_load_i : assert (!active_q || loaded_q);
  end

endmodule

bind fn_vqdec_books M060_check u_M060_check (.*);
