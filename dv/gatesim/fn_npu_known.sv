// Handshake outputs and the interrupt of the whole design's netlist must be known once reset has been applied

module fn_npu_known
  import fn_axi_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input lite_rsp_t  s_axil_rsp_o,
    input lp_rd_req_t m_axi_lpr0_req_o,
    input lp_rd_req_t m_axi_lpr1_req_o,
    input lp_wr_req_t m_axi_lpw_req_o,
    input nm_rd_req_t m_axi_nm_req_o,
    input logic       irq_o
);

  logic reset_seen;
  int unsigned checked_cycles;
  int unsigned unknown_cycles;

  initial begin
    reset_seen = 1'b0;
    checked_cycles = 0;
    unknown_cycles = 0;
  end

  always @(negedge rst_ni) reset_seen <= 1'b1;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && rst_ni === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown(
              {
                s_axil_rsp_o.aw_ready,
                s_axil_rsp_o.w_ready,
                s_axil_rsp_o.b_valid,
                s_axil_rsp_o.ar_ready,
                s_axil_rsp_o.r_valid,
                m_axi_lpr0_req_o.ar_valid,
                m_axi_lpr0_req_o.r_ready,
                m_axi_lpr1_req_o.ar_valid,
                m_axi_lpr1_req_o.r_ready,
                m_axi_lpw_req_o.aw_valid,
                m_axi_lpw_req_o.w_valid,
                m_axi_lpw_req_o.b_ready,
                m_axi_nm_req_o.ar_valid,
                m_axi_nm_req_o.r_ready,
                irq_o
              }
          )) begin
        unknown_cycles <= unknown_cycles + 1;
        if (unknown_cycles < 5)
          $error("fn_npu: a handshake output or irq_o is unknown after reset");
      end
    end
  end

  final begin
    if (checked_cycles == 0) $error("fn_npu: reset never released, no output checked");
    else if (unknown_cycles != 0)
      $error("fn_npu: outputs unknown in %0d of %0d cycles", unknown_cycles, checked_cycles);
    else $display("gate level: fn_npu handshake outputs known over %0d cycles", checked_cycles);
  end

endmodule

bind fn_npu fn_npu_known u_known (.*);
