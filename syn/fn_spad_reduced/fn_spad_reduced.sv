// Scratchpad with every bank cut to one 256-word macro, for layout only

module fn_spad_reduced
  import fn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic      [NumSpadLanes-1:0] req_valid_i,
    output logic      [NumSpadLanes-1:0] req_ready_o,
    input  spad_req_t [NumSpadLanes-1:0] req_i,
    output logic      [NumSpadLanes-1:0] rsp_valid_o,
    output spad_rsp_t [NumSpadLanes-1:0] rsp_o,
    output logic      [NumSpadLanes-1:0] wr_done_o
);

  fn_spad #(
      .BANK_DEPTH_MAX(256)
  ) u_spad (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i      (req_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o      (rsp_o),
      .wr_done_o  (wr_done_o)
  );

endmodule
