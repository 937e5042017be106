// Test plan cover point inside the rotation unit, bound into the top-level testbenches

module fn_rot_cover (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        lower_pass_start,
    input logic        both_active,
    input logic [31:0] upper_rows,
    input logic [31:0] lower_rows,
    input logic [31:0] upper_span,
    input logic [31:0] lower_start
);

  // The lower pass starts inside the upper pass's span, and the overlap begins or ends inside a
  // block of one of the passes rather than on a block edge of both
  logic overlap, uneven;

  assign overlap = both_active && upper_span > lower_start;
  assign uneven = upper_rows != 0 && lower_rows != 0 &&
      (lower_start % upper_rows != 0 || (upper_span - lower_start) % lower_rows != 0);

  cp_rotation_uneven_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lower_pass_start && overlap && uneven);

endmodule

bind fn_rot fn_rot_cover u_fn_rot_cover (
    .clk_i,
    .rst_ni,
    .lower_pass_start(state_q == StatePass && next_lower),
    .both_active(upper_active_q && lower_active_q),
    .upper_rows(32'(upper_rows_q)),
    .lower_rows(32'(lower_rows_q)),
    .upper_span(32'(upper_span_q)),
    .lower_start(32'(lower_start_q))
);
