// Read side of the vector unit: groups of up to four word reads on the four read lanes.
// Each lane holds one request until the scratchpad takes it and counts its outstanding reads
// against its response FIFO, so a response always has room. A group's descriptor waits in
// order until every lane it used has returned its word.

`include "fn_assert.svh"

module fn_vec_reader
  import fn_pkg::*;
  import fn_vec_pkg::*;
#(
    parameter int unsigned DESC_W = 32,
    parameter int unsigned DEPTH  = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      group_valid_i,
    output logic                      group_ready_o,
    input  logic      [ReadLanes-1:0] group_lanes_i,
    input  tb_addr_t  [ReadLanes-1:0] group_addr_i,
    input  logic      [   DESC_W-1:0] group_desc_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output logic      [ReadLanes-1:0] out_lanes_o,
    output logic      [   DESC_W-1:0] out_desc_o,
    output word_t     [ReadLanes-1:0] out_data_o,
    output logic                      empty_o,
    output logic      [ReadLanes-1:0] spad_valid_o,
    input  logic      [ReadLanes-1:0] spad_ready_i,
    output spad_req_t [ReadLanes-1:0] spad_req_o,
    input  logic      [ReadLanes-1:0] spad_rsp_valid_i,
    input  spad_rsp_t [ReadLanes-1:0] spad_rsp_i
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  // Descriptors in group order
  logic desc_push, desc_ready, desc_valid;
  logic [ReadLanes+DESC_W-1:0] desc_out;

  // Per-lane request registers and response FIFOs
  logic [ReadLanes-1:0] hold_valid_q, hold_free, lane_needed, data_valid, data_pop;
  tb_addr_t [ReadLanes-1:0] hold_addr_q;
  logic [ReadLanes-1:0][CountW-1:0] outstanding_q;
  logic [ReadLanes-1:0] credit;

  for (genvar lane = 0; lane < ReadLanes; lane++) begin : g_lane
    logic fire;
    logic fifo_ready;

    assign credit[lane] = outstanding_q[lane] < CountW'(DEPTH);
    assign fire = hold_valid_q[lane] && credit[lane] && spad_ready_i[lane];
    assign hold_free[lane] = !hold_valid_q[lane] || fire;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q[lane]  <= 1'b0;
        outstanding_q[lane] <= '0;
      end else begin
        if (group_valid_i && group_ready_o && group_lanes_i[lane]) begin
          hold_valid_q[lane] <= 1'b1;
        end else if (fire) begin
          hold_valid_q[lane] <= 1'b0;
        end
        outstanding_q[lane] <= outstanding_q[lane] + CountW'(fire) - CountW'(data_pop[lane]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (group_valid_i && group_ready_o && group_lanes_i[lane]) begin
        hold_addr_q[lane] <= group_addr_i[lane];
      end
    end

    assign spad_valid_o[lane] = hold_valid_q[lane] && credit[lane];
    assign spad_req_o[lane].write = 1'b0;
    assign spad_req_o[lane].addr = SpadTbBase | spad_addr_t'(hold_addr_q[lane]);
    assign spad_req_o[lane].wdata = '0;

    /* verilator lint_off PINCONNECTEMPTY */
    fn_fifo #(
        .WIDTH($bits(word_t)),
        .DEPTH(DEPTH)
    ) u_data (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(spad_rsp_valid_i[lane]),
        .in_ready_o(fifo_ready),
        .in_data_i(spad_rsp_i[lane].rdata),
        .out_valid_o(data_valid[lane]),
        .out_ready_i(data_pop[lane]),
        .out_data_o(out_data_o[lane]),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    `FN_ASSERT(response_has_room_a, spad_rsp_valid_i[lane] |-> fifo_ready)
    `FN_ASSERT_HANDSHAKE(request_hs_a, spad_valid_o[lane], spad_ready_i[lane], spad_req_o[lane])
  end

  // A group is taken when every lane it names can hold a new request
  assign group_ready_o = desc_ready && ((group_lanes_i & ~hold_free) == '0);
  assign desc_push = group_valid_i && group_ready_o;

  /* verilator lint_off PINCONNECTEMPTY */
  fn_fifo #(
      .WIDTH(ReadLanes + DESC_W),
      .DEPTH(DEPTH)
  ) u_desc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(desc_push),
      .in_ready_o(desc_ready),
      .in_data_i({group_lanes_i, group_desc_i}),
      .out_valid_o(desc_valid),
      .out_ready_i(out_valid_o && out_ready_i),
      .out_data_o(desc_out),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {lane_needed, out_desc_o} = desc_out;
  assign out_lanes_o = lane_needed;
  assign out_valid_o = desc_valid && ((lane_needed & ~data_valid) == '0);
  assign data_pop = (out_valid_o && out_ready_i) ? lane_needed : '0;
  assign empty_o = !desc_valid && hold_valid_q == '0;

  `FN_ASSERT_KNOWN(group_valid_known_a, group_valid_i)

endmodule
