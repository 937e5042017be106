// Checker for mutant M068, bound into fn_tensor_wfetch: the ring register is read only while a
// fetch is active or a request is presented, and then it has been loaded from a job since the
// last reset.

module M068_check
  import fn_tensor_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       start,
    input logic                       loading_q,
    input logic                       active_q,
    input logic [WeightReadLanes-1:0] presented_q
);

  logic started_q = 1'b0;
  logic loaded_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (start) begin
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      ring_after_load_i : assert (!(loading_q || active_q || presented_q != '0) || loaded_q);
    end
  end

endmodule

bind fn_tensor_wfetch M068_check u_M068_check (.*);
