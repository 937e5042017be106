// MAC array of 128 weight lanes by 8 token lanes with INT32 accumulators and the hold bank.
// Each cell multiplies in one stage and adds the product into its accumulator in the next,
// starting from zero at a group's first channel. A capturing channel also writes the sums into
// the hold bank, which the drain empties as a shift register, lane 0 first, with the group scales.

`include "fn_assert.svh"

module fn_tensor_array
  import fn_pkg::*;
  import fn_fp_pkg::*;
  import fn_tensor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input mac_ctrl_t                   ctrl_i,
    input operand_t  [WeightLanes-1:0] weights_i,
    input operand_t  [ TokenLanes-1:0] acts_i,
    input fp16_t     [WeightLanes-1:0] scales_i,

    input  logic                      shift_i,
    output acc_t     [TokenLanes-1:0] hold_lane_o,
    output fp16_t                     hold_scale_o,
    output logic                      capture_o,
    output capture_t                  capture_meta_o,
    output logic                      scale_pop_o,
    output logic                      mac_busy_o
);

  mac_ctrl_t ctrl_q;
  acc_t [WeightLanes-1:0][TokenLanes-1:0] hold, hold_next;
  fp16_t [WeightLanes-1:0] hold_scale_q;
  logic capture_data, capture_scales;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= ctrl_i;
    end
  end

  assign capture_data   = ctrl_q.capture && ctrl_q.add;
  assign capture_scales = capture_data && ctrl_q.meta.uses_queue;

  // Cells
  // We clear the accumulators while a group's first channel is still in the operand register,
  // so the wide first flag stays off the adder path. The last lane of the hold bank keeps its
  // word on a shift.
  for (genvar lane = 0; lane < WeightLanes; lane++) begin : g_lane
    if (lane < WeightLanes - 1) begin : g_next
      assign hold_next[lane] = hold[lane+1];
    end else begin : g_last
      assign hold_next[lane] = hold[lane];
    end

    for (genvar token = 0; token < TokenLanes; token++) begin : g_token
      fn_tensor_mac u_mac (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .weight_i   (weights_i[lane]),
          .act_i      (acts_i[token]),
          .clear_i    (ctrl_i.first),
          .add_i      (ctrl_q.add),
          .capture_i  (capture_data),
          .shift_i    (shift_i),
          .hold_next_i(hold_next[lane][token]),
          .hold_o     (hold[lane][token])
      );
    end
  end

  // Hold scales
  always_ff @(posedge clk_i) begin
    if (capture_scales) begin
      hold_scale_q <= scales_i;
    end else if (shift_i) begin
      for (int lane = 0; lane < WeightLanes - 1; lane++) begin
        hold_scale_q[lane] <= hold_scale_q[lane+1];
      end
    end
  end

  assign hold_lane_o = hold[0];
  assign hold_scale_o = hold_scale_q[0];
  assign capture_o = ctrl_q.capture;
  assign capture_meta_o = ctrl_q.meta;
  assign scale_pop_o = capture_scales;
  assign mac_busy_o = ctrl_q.add;

  // Checks
  `FN_ASSERT(capture_carries_data_a, ctrl_q.capture |-> ctrl_q.add != ctrl_q.meta.marker)
  `FN_ASSERT(first_has_add_a, ctrl_q.first |-> ctrl_q.add)
  `FN_COVER(capture_while_shifting_c, capture_data && shift_i)

endmodule
