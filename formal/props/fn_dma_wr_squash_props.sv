// Squash properties of the DMA write side

`include "fn_assert.svh"

module fn_dma_wr_squash_props
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input lp_wr_req_t                  m_axi_lpw_req_o,
    input lp_wr_rsp_t                  m_axi_lpw_rsp_i,
    input epoch_t     [    NumCtx-1:0] epoch_i,
    input logic       [    NumCtx-1:0] abort_i,
    input logic       [    NumCtx-1:0] busy_o,
    input logic                        issue_burst,
    input wr_burst_t                   burst,
    input logic       [WriteSlotW-1:0] free_slot,
    input logic                        fault_valid_o
);

  // Data bursts from their start (taken into the AW channel) to their write response, with the
  // context and epoch they started in and whether their context was aborted since
  logic aw_sent, b_taken, b_old;
  logic [WriteSlots-1:0] started_q, sent_q, aborted_q;
  ctx_t [WriteSlots-1:0] ctx_q;
  epoch_t [WriteSlots-1:0] epoch_q;
  lp_id_t [WriteSlots-1:0] sent_id_q;
  logic [NumCtx-1:0] outstanding;

  assign aw_sent = m_axi_lpw_req_o.aw_valid && m_axi_lpw_rsp_i.aw_ready;
  assign b_taken = m_axi_lpw_rsp_i.b_valid && m_axi_lpw_req_o.b_ready;
  assign b_old = b_taken && started_q[m_axi_lpw_rsp_i.b.id.slot] &&
      (aborted_q[m_axi_lpw_rsp_i.b.id.slot] ||
       epoch_q[m_axi_lpw_rsp_i.b.id.slot] != epoch_i[ctx_q[m_axi_lpw_rsp_i.b.id.slot]]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
      sent_q <= '0;
      aborted_q <= '0;
    end else begin
      for (int slot = 0; slot < WriteSlots; slot++) begin
        if (started_q[slot] && abort_i[ctx_q[slot]]) aborted_q[slot] <= 1'b1;
      end
      if (b_taken) begin
        started_q[m_axi_lpw_rsp_i.b.id.slot] <= 1'b0;
        sent_q[m_axi_lpw_rsp_i.b.id.slot] <= 1'b0;
      end
      if (aw_sent) sent_q[m_axi_lpw_req_o.aw.id.slot] <= 1'b1;
      if (issue_burst) begin
        started_q[free_slot] <= burst.client == ClientData;
        aborted_q[free_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_burst) begin
      ctx_q[free_slot]   <= burst.ctx;
      epoch_q[free_slot] <= burst.epoch;
    end
    if (aw_sent) sent_id_q[m_axi_lpw_req_o.aw.id.slot] <= m_axi_lpw_req_o.aw.id;
  end

  always_comb begin
    outstanding = '0;
    for (int slot = 0; slot < WriteSlots; slot++) begin
      if (started_q[slot]) outstanding[ctx_q[slot]] = 1'b1;
    end
  end

  // The fault of a B is registered, so it is checked against the B of the cycle before
  logic b_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_old_q <= 1'b0;
    end else begin
      b_old_q <= b_old;
    end
  end

`ifdef FORMAL
  logic started_fm_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_fm_q <= 1'b1;
  end

  // The memory answers only IDs it was given
  always_comb begin
    if (!started_fm_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (!m_axi_lpw_rsp_i.b_valid || (sent_q[m_axi_lpw_rsp_i.b.id.slot]
                                           && m_axi_lpw_rsp_i.b.id
                                           == sent_id_q[m_axi_lpw_rsp_i.b.id.slot]));
    end
  end

  // Proof form
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    always_comb begin
      if (rst_ni) begin
        busy_while_outstanding_i : assert (!outstanding[c] || busy_o[c]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      no_start_in_abort_i :
      assert (!(issue_burst && burst.client == ClientData && abort_i[burst.ctx]));
      old_response_no_fault_i : assert (!(b_old_q && fault_valid_o));
    end
  end
`else
  // Simulation form
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    `FN_ASSERT(busy_while_outstanding_a, outstanding[c] |-> busy_o[c])
  end
  `FN_ASSERT(no_start_in_abort_a, issue_burst && burst.client == ClientData |-> !abort_i[burst.ctx])
  `FN_ASSERT(old_response_no_fault_a, b_old |=> !fault_valid_o)
`endif

endmodule

bind fn_dma_wr fn_dma_wr_squash_props u_fn_dma_wr_squash_props (.*);
