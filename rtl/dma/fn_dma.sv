// DMA between LPDDR and the scratchpad. The read side streams LD commands, program fetches and
// token-history reads over the two read managers, and the write side sends ST commands and history
// writes over the write manager. Errors of the current epoch fault their context once per epoch.

`include "fn_assert.svh"

module fn_dma
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LPDDR managers
    output lp_rd_req_t m_axi_lpr0_req_o,
    input  lp_rd_rsp_t m_axi_lpr0_rsp_i,
    output lp_rd_req_t m_axi_lpr1_req_o,
    input  lp_rd_rsp_t m_axi_lpr1_rsp_i,
    output lp_wr_req_t m_axi_lpw_req_o,
    input  lp_wr_rsp_t m_axi_lpw_rsp_i,

    // Context state
    input  ctx_cfg_t [NumCtx-1:0] ctx_cfg_i,
    input  step_t    [NumCtx-1:0] step_i,
    input  epoch_t   [NumCtx-1:0] epoch_i,
    input  logic     [NumCtx-1:0] abort_i,
    output logic     [NumCtx-1:0] wr_busy_o,
    output logic     [NumCtx-1:0] rd_busy_o,

    // LD queue
    input  logic [NumCtx-1:0] ld_cmd_valid_i,
    output logic [NumCtx-1:0] ld_cmd_ready_o,
    input  cmd_t [NumCtx-1:0] ld_cmd_i,
    output logic [NumCtx-1:0] ld_cpl_valid_o,
    output cpl_t [NumCtx-1:0] ld_cpl_o,

    // ST queue
    input  logic [NumCtx-1:0] st_cmd_valid_i,
    output logic [NumCtx-1:0] st_cmd_ready_o,
    input  cmd_t [NumCtx-1:0] st_cmd_i,
    output logic [NumCtx-1:0] st_cpl_valid_o,
    output cpl_t [NumCtx-1:0] st_cpl_o,

    // Program fetch
    input  logic         prog_rd_valid_i,
    output logic         prog_rd_ready_o,
    input  prog_rd_req_t prog_rd_i,
    output logic         prog_data_valid_o,
    output prog_data_t   prog_data_o,

    // Token history
    input  logic      hist_req_valid_i,
    output logic      hist_req_ready_o,
    input  hist_req_t hist_req_i,
    output logic      hist_rsp_valid_o,
    output hist_rsp_t hist_rsp_o,

    // Rings
    output ring_ptr_t              wb_landed_o,
    input  ring_ptr_t              wb_release_i,
    output ring_ptr_t [NumCtx-1:0] kvb_landed_o,
    input  ring_ptr_t [NumCtx-1:0] kvb_release_i,
    input  logic      [NumCtx-1:0] ring_reset_i,

    // Scratchpad lanes
    output logic      [1:0] spad_wr_valid_o,
    input  logic      [1:0] spad_wr_ready_i,
    output spad_req_t [1:0] spad_wr_o,
    input  logic      [1:0] spad_wr_done_i,
    output logic            spad_rd_valid_o,
    input  logic            spad_rd_ready_i,
    output spad_req_t       spad_rd_o,
    input  logic            spad_rd_rsp_valid_i,
    input  spad_rsp_t       spad_rd_rsp_i,

    // Errors
    output logic fault_valid_o,
    output fault_t fault_o,
    output logic [NumCtx-1:0][1:0] stale_errors_o
);

  // Out-of-reset flag: commands and requests are taken, and responses accepted, only once it is
  // set, so nothing is taken in reset and no reset net feeds the handshakes
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // History client
  logic hist_rd_valid, hist_rd_ready, hist_wr_valid, hist_wr_ready;
  rd_burst_t hist_rd;
  wr_burst_t hist_wr;
  word_t [1:0] hist_wdata;
  logic [1:0][WordBytes-1:0] hist_wstrb;
  logic [NumReadPorts-1:0] hist_beat_valid, hist_beat_part, hist_beat_error, hist_beat_decerr;
  word_t [NumReadPorts-1:0] hist_beat_data;
  logic hist_b_valid, hist_b_error;
  logic hist_b_part;
  logic hist_ready;

  fn_dma_hist u_hist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (hist_req_valid_i && enable_q),
      .req_ready_o  (hist_ready),
      .req_i        (hist_req_i),
      .rsp_valid_o  (hist_rsp_valid_o),
      .rsp_o        (hist_rsp_o),
      .rd_valid_o   (hist_rd_valid),
      .rd_ready_i   (hist_rd_ready),
      .rd_o         (hist_rd),
      .beat_valid_i (hist_beat_valid),
      .beat_part_i  (hist_beat_part),
      .beat_data_i  (hist_beat_data),
      .beat_error_i (hist_beat_error),
      .beat_decerr_i(hist_beat_decerr),
      .wr_valid_o   (hist_wr_valid),
      .wr_ready_i   (hist_wr_ready),
      .wr_o         (hist_wr),
      .wdata_o      (hist_wdata),
      .wstrb_o      (hist_wstrb),
      .b_valid_i    (hist_b_valid),
      .b_error_i    (hist_b_error),
      .b_part_i     (hist_b_part)
  );

  // Read side
  lp_rd_req_t lpr0_req, lpr1_req;
  logic [NumCtx-1:0] ld_ready;
  logic prog_ready;
  logic [NumReadPorts-1:0] rd_fault_valid;
  logic [NumReadPorts-1:0][NumCtx-1:0] rd_stale_error;
  fault_t [NumReadPorts-1:0] rd_fault;

  fn_dma_rd u_rd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .m_axi_lpr0_req_o  (lpr0_req),
      .m_axi_lpr0_rsp_i  (m_axi_lpr0_rsp_i),
      .m_axi_lpr1_req_o  (lpr1_req),
      .m_axi_lpr1_rsp_i  (m_axi_lpr1_rsp_i),
      .ctx_cfg_i         (ctx_cfg_i),
      .step_i            (step_i),
      .epoch_i           (epoch_i),
      .abort_i           (abort_i),
      .busy_o            (rd_busy_o),
      .ld_cmd_valid_i    (ld_cmd_valid_i & {NumCtx{enable_q}}),
      .ld_cmd_ready_o    (ld_ready),
      .ld_cmd_i          (ld_cmd_i),
      .ld_cpl_valid_o    (ld_cpl_valid_o),
      .ld_cpl_o          (ld_cpl_o),
      .prog_rd_valid_i   (prog_rd_valid_i && enable_q),
      .prog_rd_ready_o   (prog_ready),
      .prog_rd_i         (prog_rd_i),
      .prog_data_valid_o (prog_data_valid_o),
      .prog_data_o       (prog_data_o),
      .hist_rd_valid_i   (hist_rd_valid),
      .hist_rd_ready_o   (hist_rd_ready),
      .hist_rd_i         (hist_rd),
      .hist_beat_valid_o (hist_beat_valid),
      .hist_beat_part_o  (hist_beat_part),
      .hist_beat_data_o  (hist_beat_data),
      .hist_beat_error_o (hist_beat_error),
      .hist_beat_decerr_o(hist_beat_decerr),
      .wb_landed_o       (wb_landed_o),
      .wb_release_i      (wb_release_i),
      .kvb_landed_o      (kvb_landed_o),
      .kvb_release_i     (kvb_release_i),
      .ring_reset_i      (ring_reset_i),
      .spad_wr_valid_o   (spad_wr_valid_o),
      .spad_wr_ready_i   (spad_wr_ready_i),
      .spad_wr_o         (spad_wr_o),
      .spad_wr_done_i    (spad_wr_done_i),
      .fault_valid_o     (rd_fault_valid),
      .fault_o           (rd_fault),
      .stale_error_o     (rd_stale_error)
  );

  // Readies are held low until the flag is set, because in reset the state behind them already
  // looks idle
  always_comb begin
    m_axi_lpr0_req_o = lpr0_req;
    m_axi_lpr1_req_o = lpr1_req;
    m_axi_lpr0_req_o.r_ready = lpr0_req.r_ready && enable_q;
    m_axi_lpr1_req_o.r_ready = lpr1_req.r_ready && enable_q;
  end

  assign ld_cmd_ready_o   = ld_ready & {NumCtx{enable_q}};
  assign prog_rd_ready_o  = prog_ready && enable_q;
  assign hist_req_ready_o = hist_ready && enable_q;

  // Write side
  logic [NumCtx-1:0] st_ready;
  logic wr_fault_valid;
  logic [NumCtx-1:0] wr_stale_error;
  fault_t wr_fault;

  fn_dma_wr u_wr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .m_axi_lpw_req_o    (m_axi_lpw_req_o),
      .m_axi_lpw_rsp_i    (m_axi_lpw_rsp_i),
      .ctx_cfg_i          (ctx_cfg_i),
      .step_i             (step_i),
      .epoch_i            (epoch_i),
      .abort_i            (abort_i),
      .busy_o             (wr_busy_o),
      .st_cmd_valid_i     (st_cmd_valid_i & {NumCtx{enable_q}}),
      .st_cmd_ready_o     (st_ready),
      .st_cmd_i           (st_cmd_i),
      .st_cpl_valid_o     (st_cpl_valid_o),
      .st_cpl_o           (st_cpl_o),
      .hist_valid_i       (hist_wr_valid),
      .hist_ready_o       (hist_wr_ready),
      .hist_i             (hist_wr),
      .hist_wdata_i       (hist_wdata),
      .hist_wstrb_i       (hist_wstrb),
      .hist_b_valid_o     (hist_b_valid),
      .hist_b_error_o     (hist_b_error),
      .hist_b_part_o      (hist_b_part),
      .spad_rd_valid_o    (spad_rd_valid_o),
      .spad_rd_ready_i    (spad_rd_ready_i),
      .spad_rd_o          (spad_rd_o),
      .spad_rd_rsp_valid_i(spad_rd_rsp_valid_i),
      .spad_rd_rsp_i      (spad_rd_rsp_i),
      .fault_valid_o      (wr_fault_valid),
      .fault_o            (wr_fault),
      .stale_error_o      (wr_stale_error)
  );

  assign st_cmd_ready_o = st_ready & {NumCtx{enable_q}};

  // Faults: the first error of an epoch is kept per context and shown one context a cycle
  localparam int unsigned NumFaultSources = NumReadPorts + 1;

  logic   [NumFaultSources-1:0] source_valid;
  fault_t [NumFaultSources-1:0] source_fault;
  logic [NumCtx-1:0] pending_d, pending_q, reported_d, reported_q;
  fault_t [NumCtx-1:0] held_d, held_q;
  epoch_t [NumCtx-1:0] reported_epoch_d, reported_epoch_q;
  logic show;
  ctx_t show_ctx;

  assign source_valid = {wr_fault_valid, rd_fault_valid};
  assign source_fault = {wr_fault, rd_fault};
  assign show = |pending_q;
  assign show_ctx = pending_q[0] ? 1'b0 : 1'b1;

  always_comb begin
    pending_d = pending_q;
    held_d = held_q;
    reported_d = reported_q;
    reported_epoch_d = reported_epoch_q;
    if (show) begin
      pending_d[show_ctx] = 1'b0;
      reported_d[show_ctx] = 1'b1;
      reported_epoch_d[show_ctx] = held_q[show_ctx].epoch;
    end
    for (int index = 0; index < NumFaultSources; index++) begin
      ctx_t ctx;
      ctx = source_fault[index].ctx;
      if (source_valid[index] && !pending_d[ctx] && !(pending_q[ctx] && show && show_ctx == ctx) &&
          !(reported_d[ctx] && reported_epoch_d[ctx] == source_fault[index].epoch)) begin
        pending_d[ctx] = 1'b1;
        held_d[ctx] = source_fault[index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      reported_q <= '0;
      reported_epoch_q <= '0;
    end else begin
      pending_q <= pending_d;
      reported_q <= reported_d;
      reported_epoch_q <= reported_epoch_d;
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= held_d;
  end

  assign fault_valid_o = show;
  assign fault_o = held_q[show_ctx];

  // Old-epoch errors of each context, both read ports and the write side
  logic [NumCtx-1:0][1:0] stale_errors_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_errors_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        stale_errors_q[ctx] <= 2'(rd_stale_error[0][ctx]) + 2'(rd_stale_error[1][ctx]) +
            2'(wr_stale_error[ctx]);
      end
    end
  end

  assign stale_errors_o = stale_errors_q;

  // Checks
  `FN_ASSERT_KNOWN(abort_known_a, abort_i)
  `FN_ASSERT_KNOWN(ring_reset_known_a, ring_reset_i)
  `FN_ASSERT(fault_current_epoch_a,
             fault_valid_o |-> fault_o.cause inside {FaultAxiSlverr, FaultAxiDecerr})
  `FN_ASSERT(fault_once_per_epoch_a,
             fault_valid_o && reported_q[show_ctx] |-> fault_o.epoch != reported_epoch_q[show_ctx])

endmodule
