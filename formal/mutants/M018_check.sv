// Checker for mutant M018, bound into fn_tensor_issue: in the rows state, the only one that reads
// rows_ready, src_d equals src_q, so the mutated select gives the same rows_ready.

module M018_check
  import fn_pkg::*;
  import fn_tensor_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic        [                2:0] state_q,
    input weight_src_e                       src_d,
    input weight_src_e                       src_q,
    input logic                              draft_valid_i,
    input logic        [WeightReadLanes-1:0] lane_valid_i,
    input logic        [WeightReadLanes-1:0] needed_lanes,
    input logic                              rows_ready
);

  // Walk state of fn_tensor_issue
  localparam logic [2:0] StRows = 3'd2;

  logic started_q = 1'b0;
  logic mutated_rows_ready;

  assign mutated_rows_ready = src_d == WeightFromDraft ? draft_valid_i :
      (needed_lanes & lane_valid_i) == needed_lanes;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni && state_q == StRows) begin
      source_held_i : assert (src_d == src_q);
      rows_ready_as_mutant_i : assert (mutated_rows_ready == rows_ready);
    end
  end

endmodule

bind fn_tensor_issue M018_check u_M018_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_q(state_q),
    .src_d(src_d),
    .src_q(src_q),
    .draft_valid_i(draft_valid_i),
    .lane_valid_i(lane_valid_i),
    .needed_lanes(needed_lanes),
    .rows_ready(rows_ready)
);
