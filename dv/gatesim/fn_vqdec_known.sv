// Control outputs of the decompressor netlist must be known once reset has been applied

module fn_vqdec_known
  import fn_pkg::*;
  import fn_axi_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input nm_rd_req_t              m_axi_nm_req_o,
    input logic       [NumCtx-1:0] busy_o,
    input logic       [NumCtx-1:0] cmd_ready_o,
    input logic       [NumCtx-1:0] cpl_valid_o,
    input logic                    draft_valid_o,
    input logic       [       1:0] spad_wr_valid_o,
    input logic                    fault_valid_o,
    input logic                    stale_error_o,
    input logic                    cb_read_o
);

  logic reset_seen;
  int unsigned checked_cycles;

  initial begin
    reset_seen = 1'b0;
    checked_cycles = 0;
  end

  always @(negedge rst_ni) reset_seen <= 1'b1;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && rst_ni === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown(
              {
                m_axi_nm_req_o.ar_valid,
                m_axi_nm_req_o.r_ready,
                busy_o,
                cmd_ready_o,
                cpl_valid_o,
                draft_valid_o,
                spad_wr_valid_o,
                fault_valid_o,
                stale_error_o,
                cb_read_o
              }
          )) begin
        $error("fn_vqdec: a control output is unknown after reset");
      end
    end
  end

  final begin
    if (checked_cycles == 0) $error("fn_vqdec: reset never released, no output checked");
    else $display("gate level: fn_vqdec control outputs known over %0d cycles", checked_cycles);
  end

endmodule

bind fn_vqdec fn_vqdec_known u_known (.*);
