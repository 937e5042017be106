// Tracker IDs of the LPDDR write manager: no ID is given to a second burst while it is outstanding

`include "fn_assert.svh"

module fn_dma_wr_props
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input lp_wr_req_t                  m_axi_lpw_req_o,
    input lp_wr_rsp_t                  m_axi_lpw_rsp_i,
    input logic                        issue_burst,
    input logic       [WriteSlots-1:0] valid_q,
    input logic       [WriteSlotW-1:0] free_slot
);

  // IDs on the bus, from the AW handshake to the B handshake
  logic aw_sent, b_taken;
  logic [WriteSlots-1:0] outstanding_d, outstanding_q;
  lp_id_t [WriteSlots-1:0] sent_id_q;

  assign aw_sent = m_axi_lpw_req_o.aw_valid && m_axi_lpw_rsp_i.aw_ready;
  assign b_taken = m_axi_lpw_rsp_i.b_valid && m_axi_lpw_req_o.b_ready;

  always_comb begin
    outstanding_d = outstanding_q;
    if (b_taken) outstanding_d[m_axi_lpw_rsp_i.b.id.slot] = 1'b0;
    if (aw_sent) outstanding_d[m_axi_lpw_req_o.aw.id.slot] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_sent) sent_id_q[m_axi_lpw_req_o.aw.id.slot] <= m_axi_lpw_req_o.aw.id;
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The memory answers only IDs it was given
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (!m_axi_lpw_rsp_i.b_valid || (outstanding_q[m_axi_lpw_rsp_i.b.id.slot]
                                           && m_axi_lpw_rsp_i.b.id
                                           == sent_id_q[m_axi_lpw_rsp_i.b.id.slot]));
    end
  end

  // Proof form
  always_comb begin
    if (rst_ni) begin
      unique_id_i : assert (!(aw_sent && outstanding_q[m_axi_lpw_req_o.aw.id.slot]));
      free_slot_idle_i : assert (!issue_burst || !valid_q[free_slot]);
      outstanding_tracked_i : assert ((outstanding_q & ~valid_q) == '0);
    end
  end
`else
  // Simulation form
  `FN_ASSERT(unique_id_a, aw_sent |-> !outstanding_q[m_axi_lpw_req_o.aw.id.slot])
  `FN_ASSERT(free_slot_idle_a, issue_burst |-> !valid_q[free_slot])
  `FN_ASSERT(outstanding_tracked_a, outstanding_q != '0 |-> (outstanding_q & ~valid_q) == '0)
  `FN_ASSERT(answer_outstanding_a,
             m_axi_lpw_rsp_i.b_valid |-> outstanding_q[m_axi_lpw_rsp_i.b.id.slot])
`endif

endmodule

bind fn_dma_wr fn_dma_wr_props u_fn_dma_wr_props (.*);
