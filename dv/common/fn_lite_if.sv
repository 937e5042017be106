// Register port and interrupt as seen by the host
`timescale 1ns / 1ps
interface fn_lite_if (
    input logic clk
);
  import fn_axi_pkg::*;

  lite_req_t req;
  lite_rsp_t rsp;
  logic irq;
  logic rst_n;

endinterface
