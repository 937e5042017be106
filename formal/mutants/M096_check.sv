// Checker for mutant M096, bound into fn_tensor_issue: the walk is in the scales state only after
// it has assigned the half flag since the last reset, at a command start or a scales beat.

module M096_check (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] state_q,
    input logic [2:0] state_d,
    input logic       fire_scales
);

  // Walk states of fn_tensor_issue
  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StScales = 3'd1;
  localparam logic [2:0] StRows = 3'd2;

  logic started_q = 1'b0;
  logic assigned_q;
  logic start;

  assign start = state_q == StIdle && (state_d == StScales || state_d == StRows);

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assigned_q <= 1'b0;
    end else if (start || fire_scales) begin
      assigned_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) half_after_assign_i : assert (state_q != StScales || assigned_q);
  end

endmodule

bind fn_tensor_issue M096_check u_M096_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_q(state_q),
    .state_d(state_d),
    .fire_scales(fire_scales)
);
