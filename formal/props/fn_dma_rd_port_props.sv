// Tracker IDs of one LPDDR read manager: no ID is given to a second burst while it is outstanding

`include "fn_assert.svh"

module fn_dma_rd_port_props
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          issue_ready_o,
    input logic                          issue_i,
    input rd_burst_t                     burst_i,
    input lp_rd_req_t                    req_o,
    input lp_rd_rsp_t                    rsp_i,
    input logic                          r_ready_o,
    input logic       [SlotsPerPort-1:0] valid_q,
    input logic       [       SlotW-1:0] free_slot,
    input logic                          r_valid,
    input lp_r_t                         r
);

  // IDs on the bus, from the AR handshake to the R handshake of the last beat
  logic ar_sent, last_taken;
  logic [SlotsPerPort-1:0] outstanding_d, outstanding_q;
  lp_id_t [SlotsPerPort-1:0] sent_id_q;

  assign ar_sent = req_o.ar_valid && rsp_i.ar_ready;
  assign last_taken = rsp_i.r_valid && r_ready_o && rsp_i.r.last;

  always_comb begin
    outstanding_d = outstanding_q;
    if (last_taken) outstanding_d[rsp_i.r.id.slot] = 1'b0;
    if (ar_sent) outstanding_d[req_o.ar.id.slot] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_sent) sent_id_q[req_o.ar.id.slot] <= req_o.ar.id;
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The generator issues only into room, and the memory answers only IDs it was given
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (!issue_i || issue_ready_o);
      assume (!rsp_i.r_valid || (outstanding_q[rsp_i.r.id.slot]
                                 && rsp_i.r.id == sent_id_q[rsp_i.r.id.slot]));
    end
  end

  // Proof form
  always_comb begin
    if (rst_ni) begin
      unique_id_i : assert (!(ar_sent && outstanding_q[req_o.ar.id.slot]));
      free_slot_idle_i : assert (!issue_i || !valid_q[free_slot]);
      outstanding_tracked_i : assert ((outstanding_q & ~valid_q) == '0);
      beat_has_tracker_i : assert (!r_valid || valid_q[r.id.slot]);
    end
  end
`else
  // Simulation form
  `FN_ASSERT(unique_id_a, ar_sent |-> !outstanding_q[req_o.ar.id.slot])
  `FN_ASSERT(free_slot_idle_a, issue_i |-> !valid_q[free_slot])
  `FN_ASSERT(outstanding_tracked_a, outstanding_q != '0 |-> (outstanding_q & ~valid_q) == '0)
  `FN_ASSERT(beat_has_tracker_a, r_valid |-> valid_q[r.id.slot])
  `FN_ASSERT(answer_outstanding_a, rsp_i.r_valid |-> outstanding_q[rsp_i.r.id.slot])
`endif

endmodule

bind fn_dma_rd_port fn_dma_rd_port_props u_fn_dma_rd_port_props (.*);
