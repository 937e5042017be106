// Test plan cover point inside a context's register set, bound into the top-level testbenches

module fn_regs_ctx_cover #(
    parameter int unsigned SHADOW_WIDTH = 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    layer_marker_i,
    input logic                    step_start_i,
    input logic                    ctx_idle_i,
    input logic [SHADOW_WIDTH-1:0] take
);

  cp_arm_at_layer_marker :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    layer_marker_i && !step_start_i && !ctx_idle_i && take != '0);

endmodule

bind fn_regs_ctx fn_regs_ctx_cover #(.SHADOW_WIDTH($bits(take))) u_fn_regs_ctx_cover (.*);
