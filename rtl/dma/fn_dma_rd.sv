// Read side of the DMA. Four clients (the LD generators of both contexts, program fetch and token
// history) offer bursts, and one is issued per cycle, round robin, to a read manager with a free
// tracker. Data lands through two scratchpad write lanes, one per manager, which the K realigner
// shares, and a beat counts as landed once the scratchpad reports it written.

`include "fn_assert.svh"

module fn_dma_rd
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output lp_rd_req_t m_axi_lpr0_req_o,
    input  lp_rd_rsp_t m_axi_lpr0_rsp_i,
    output lp_rd_req_t m_axi_lpr1_req_o,
    input  lp_rd_rsp_t m_axi_lpr1_rsp_i,

    input  ctx_cfg_t [NumCtx-1:0] ctx_cfg_i,
    input  step_t    [NumCtx-1:0] step_i,
    input  epoch_t   [NumCtx-1:0] epoch_i,
    input  logic     [NumCtx-1:0] abort_i,
    output logic     [NumCtx-1:0] busy_o,

    input  logic [NumCtx-1:0] ld_cmd_valid_i,
    output logic [NumCtx-1:0] ld_cmd_ready_o,
    input  cmd_t [NumCtx-1:0] ld_cmd_i,
    output logic [NumCtx-1:0] ld_cpl_valid_o,
    output cpl_t [NumCtx-1:0] ld_cpl_o,

    input  logic         prog_rd_valid_i,
    output logic         prog_rd_ready_o,
    input  prog_rd_req_t prog_rd_i,
    output logic         prog_data_valid_o,
    output prog_data_t   prog_data_o,

    input  logic                         hist_rd_valid_i,
    output logic                         hist_rd_ready_o,
    input  rd_burst_t                    hist_rd_i,
    output logic      [NumReadPorts-1:0] hist_beat_valid_o,
    output logic      [NumReadPorts-1:0] hist_beat_part_o,
    output word_t     [NumReadPorts-1:0] hist_beat_data_o,
    output logic      [NumReadPorts-1:0] hist_beat_error_o,
    output logic      [NumReadPorts-1:0] hist_beat_decerr_o,

    output ring_ptr_t              wb_landed_o,
    input  ring_ptr_t              wb_release_i,
    output ring_ptr_t [NumCtx-1:0] kvb_landed_o,
    input  ring_ptr_t [NumCtx-1:0] kvb_release_i,
    input  logic      [NumCtx-1:0] ring_reset_i,

    output logic      [1:0] spad_wr_valid_o,
    input  logic      [1:0] spad_wr_ready_i,
    output spad_req_t [1:0] spad_wr_o,
    input  logic      [1:0] spad_wr_done_i,

    output logic [NumReadPorts-1:0] fault_valid_o,
    output fault_t [NumReadPorts-1:0] fault_o,
    output logic [NumReadPorts-1:0][NumCtx-1:0] stale_error_o
);

  localparam int unsigned NumSources = 4;
  localparam int unsigned SourceProg = 2;
  localparam int unsigned SourceHist = 3;

  // Burst sources
  logic [NumSources-1:0] source_valid, source_ready;
  rd_burst_t [NumSources-1:0] source;
  logic [NumCtx-1:0] gen_busy;
  ring_ptr_t [NumCtx-1:0] wb_landed;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_gen
    fn_dma_rd_gen #(
        .CTX(1'(ctx))
    ) u_gen (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cmd_valid_i  (ld_cmd_valid_i[ctx]),
        .cmd_ready_o  (ld_cmd_ready_o[ctx]),
        .cmd_i        (ld_cmd_i[ctx]),
        .step_i       (step_i[ctx]),
        .kv_cap_log2_i(ctx_cfg_i[ctx].kv_cap_log2),
        .abort_i      (abort_i[ctx]),
        .ring_reset_i (ring_reset_i[ctx]),
        .wb_release_i (wb_release_i),
        .kvb_release_i(kvb_release_i[ctx]),
        .out_valid_o  (source_valid[ctx]),
        .out_ready_i  (source_ready[ctx]),
        .out_o        (source[ctx]),
        .busy_o       (gen_busy[ctx])
    );
  end

  fn_dma_prog u_prog (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(prog_rd_valid_i),
      .req_ready_o(prog_rd_ready_o),
      .req_i      (prog_rd_i),
      .out_valid_o(source_valid[SourceProg]),
      .out_ready_i(source_ready[SourceProg]),
      .out_o      (source[SourceProg])
  );

  assign source_valid[SourceHist] = hist_rd_valid_i;
  assign source[SourceHist] = hist_rd_i;
  assign hist_rd_ready_o = source_ready[SourceHist];

  // Ports, realigner and landing
  logic [NumReadPorts-1:0] port_ready, port_issue;
  lp_rd_req_t [NumReadPorts-1:0] port_req;
  lp_rd_rsp_t [NumReadPorts-1:0] port_rsp;
  logic [NumReadPorts-1:0] lane_valid, lane_ready;
  lane_beat_t [NumReadPorts-1:0] lane;
  logic [NumReadPorts-1:0][NumCtx-1:0] lane_busy;
  logic [NumReadPorts-1:0] stage_valid;
  logic [NumReadPorts-1:0][KvRowW-1:0] stage_row;
  logic [NumReadPorts-1:0][KvSourceW-1:0] stage_word;
  word_t [NumReadPorts-1:0] stage_data;
  logic [NumReadPorts-1:0] stage_error;
  logic [NumReadPorts-1:0] prog_valid, prog_ready;
  prog_beat_t [NumReadPorts-1:0] prog_beat;
  logic [UnitW-1:0] issue_unit;
  logic [KvRowW-1:0] issue_row;
  rd_burst_t issue_burst;

  assign m_axi_lpr0_req_o = port_req[0];
  assign m_axi_lpr1_req_o = port_req[1];
  assign port_rsp[0] = m_axi_lpr0_rsp_i;
  assign port_rsp[1] = m_axi_lpr1_rsp_i;

  for (genvar port = 0; port < NumReadPorts; port++) begin : g_port
    fn_dma_rd_port u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .issue_ready_o(port_ready[port]),
        .issue_i      (port_issue[port]),
        .burst_i      (issue_burst),
        .unit_i       (issue_unit),
        .row_i        (issue_row),
        .req_o        (port_req[port]),
        .rsp_i        (port_rsp[port]),
        .r_ready_o    (),
        .epoch_i      (epoch_i),
        .abort_i      (abort_i),
        .lane_valid_o (lane_valid[port]),
        .lane_ready_i (lane_ready[port]),
        .lane_o       (lane[port]),
        .lane_busy_o  (lane_busy[port]),
        .stage_valid_o(stage_valid[port]),
        .stage_row_o  (stage_row[port]),
        .stage_word_o (stage_word[port]),
        .stage_data_o (stage_data[port]),
        .stage_error_o(stage_error[port]),
        .prog_valid_o (prog_valid[port]),
        .prog_ready_i (prog_ready[port]),
        .prog_o       (prog_beat[port]),
        .hist_valid_o (hist_beat_valid_o[port]),
        .hist_part_o  (hist_beat_part_o[port]),
        .hist_data_o  (hist_beat_data_o[port]),
        .hist_error_o (hist_beat_error_o[port]),
        .hist_decerr_o(hist_beat_decerr_o[port]),
        .fault_valid_o(fault_valid_o[port]),
        .fault_o      (fault_o[port]),
        .stale_error_o(stale_error_o[port])
    );
  end

  logic row_free;
  logic [KvRowW-1:0] row_id;
  logic row_alloc, row_issue;
  kv_row_t row_alloc_data;
  logic align_valid, align_ready;
  lane_beat_t align_beat;
  logic [NumCtx-1:0] align_busy;

  fn_dma_kv_align u_align (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_free_o   (row_free),
      .row_id_o     (row_id),
      .alloc_i      (row_alloc),
      .alloc_row_i  (row_alloc_data),
      .issue_i      (row_issue),
      .issue_row_i  (issue_row),
      .issue_words_i(KvSourceW'(issue_burst.beats)),
      .epoch_i      (epoch_i),
      .abort_i      (abort_i),
      .stage_valid_i(stage_valid),
      .stage_row_i  (stage_row),
      .stage_word_i (stage_word),
      .stage_data_i (stage_data),
      .stage_error_i(stage_error),
      .out_valid_o  (align_valid),
      .out_ready_i  (align_ready),
      .out_o        (align_beat),
      .busy_o       (),
      .write_busy_o (align_busy)
  );

  logic [NumCtx-1:0] unit_alloc, unit_full, landed_busy;
  logic [NumCtx-1:0] unwritten_busy;
  logic [NumCtx-1:0][UnitW-1:0] tail_unit;
  logic [NumCtx-1:0][1:0] done_valid;
  logic [1:0][UnitW-1:0] done_unit;
  logic [1:0] done_error;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_landed
    epoch_t cpl_epoch;

    fn_dma_landed u_landed (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .alloc_i      (unit_alloc[ctx]),
        .alloc_words_i(issue_burst.unit_words),
        .alloc_dest_i (issue_burst.dest),
        .alloc_last_i (issue_burst.unit_last),
        .alloc_epoch_i(issue_burst.epoch),
        .alloc_done_i (issue_burst.beats == '0),
        .alloc_unit_o (tail_unit[ctx]),
        .full_o       (unit_full[ctx]),
        .done_valid_i (done_valid[ctx]),
        .done_unit_i  (done_unit),
        .done_error_i (done_error),
        .abort_i      (abort_i[ctx]),
        .ring_reset_i (ring_reset_i[ctx]),
        .wb_landed_o  (wb_landed[ctx]),
        .kvb_landed_o (kvb_landed_o[ctx]),
        .cpl_valid_o  (ld_cpl_valid_o[ctx]),
        .cpl_epoch_o  (cpl_epoch),
        .busy_o       (landed_busy[ctx])
    );

    assign ld_cpl_o[ctx] = '{ctx: 1'(ctx), epoch: cpl_epoch};
    assign busy_o[ctx] = gen_busy[ctx] || landed_busy[ctx] || unwritten_busy[ctx] ||
        lane_busy[0][ctx] || lane_busy[1][ctx] || align_busy[ctx];
  end

  assign wb_landed_o = wb_landed[0];

  // Issue: one burst a cycle, round robin over the sources
  logic [NumSources-1:0] eligible, grant;
  logic [$clog2(NumSources)-1:0] grant_index;
  logic any_port, issue_port, toggle_q;
  logic [NumCtx-1:0][ UnitW-1:0] row_unit_q;
  logic [NumCtx-1:0][KvRowW-1:0] row_q;
  logic accept, needs_unit;

  assign any_port = |port_ready;

  always_comb begin
    for (int index = 0; index < NumSources; index++) begin
      logic data, unit;
      data = source[index].client == ClientData;
      unit = !source[index].kv_row || source[index].row_first;
      eligible[index] = source_valid[index] && (source[index].beats == '0 || any_port);
      if (data) begin
        eligible[index] = eligible[index] && !abort_i[source[index].ctx] &&
            !(unit && unit_full[source[index].ctx]) &&
            !(source[index].kv_row && source[index].row_first && !row_free);
      end
    end
  end

  fn_arb_rr #(
      .N(NumSources)
  ) u_issue_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .accept_i     (accept),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  assign accept = |eligible;
  assign source_ready = accept ? grant : '0;
  assign issue_burst = source[grant_index];
  assign needs_unit = issue_burst.client == ClientData &&
      (!issue_burst.kv_row || issue_burst.row_first);

  // Ports take turns when both have room
  assign issue_port = port_ready[toggle_q] ? toggle_q : !toggle_q;
  assign port_issue[0] = accept && issue_burst.beats != '0 && issue_port == 1'b0;
  assign port_issue[1] = accept && issue_burst.beats != '0 && issue_port == 1'b1;

  always_comb begin
    unit_alloc = '0;
    unit_alloc[issue_burst.ctx] = accept && needs_unit;
  end

  assign issue_unit = needs_unit ? tail_unit[issue_burst.ctx] : row_unit_q[issue_burst.ctx];
  assign issue_row = issue_burst.row_first ? row_id : row_q[issue_burst.ctx];
  assign row_alloc = accept && issue_burst.client == ClientData && issue_burst.kv_row &&
      issue_burst.row_first;
  assign row_issue = accept && issue_burst.client == ClientData && issue_burst.kv_row;
  assign row_alloc_data = '{
          ctx: issue_burst.ctx,
          epoch: issue_burst.epoch,
          spad_addr: issue_burst.spad_addr,
          shift: issue_burst.shift,
          source_words: issue_burst.source_words,
          unit: tail_unit[issue_burst.ctx]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      toggle_q <= 1'b0;
    end else if (accept && issue_burst.beats != '0) begin
      toggle_q <= !issue_port;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_alloc) begin
      row_unit_q[issue_burst.ctx] <= tail_unit[issue_burst.ctx];
      row_q[issue_burst.ctx] <= row_id;
    end
  end

  // Write lanes: lane 0 for manager 0, lane 1 shared by manager 1 and the realigner
  lane_beat_t [1:0] lane_out;
  logic [1:0] lane_out_valid, lane_pop, written_push;
  landing_t [1:0] written_head;
  logic [1:0][WrittenCountW-1:0] written_count;

  // The realigner takes lane 1 when it has a word ready, unless a beat of manager 1 is already
  // shown to the scratchpad and waits, because a shown request stays until taken
  logic use_align, shown_align_q, hold_port;
  logic [1:0] shown_q;
  lane_beat_t [1:0] lane_pick;

  assign hold_port = shown_q[1] && !shown_align_q;
  assign use_align = align_valid && !hold_port;
  assign lane_pick[0] = lane[0];
  assign lane_out_valid[0] = lane_valid[0];
  assign lane_pick[1] = use_align ? align_beat : lane[1];
  assign lane_out_valid[1] = use_align || lane_valid[1];

  // The lane FIFOs and the realigner clear the write of a word whose context was aborted while it
  // waited. A word already shown to the scratchpad keeps its write, though, because a shown
  // request stays until taken; the context stays busy until the scratchpad reports it written.
  always_comb begin
    lane_out = lane_pick;
    for (int index = 0; index < 2; index++) begin
      lane_out[index].write = lane_pick[index].write || shown_q[index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= '0;
      shown_align_q <= 1'b0;
    end else begin
      shown_q <= spad_wr_valid_o & ~spad_wr_ready_i;
      shown_align_q <= use_align;
    end
  end

  // A beat taken by the scratchpad waits in a queue of its lane until the scratchpad reports it
  // written, and only then marks its unit, so the landed watermarks never run ahead of the data.
  // A stale beat, which writes nothing, passes only when its lane has no beat waiting, so the
  // marks of a lane keep their order. At most three beats wait: two in the scratchpad's request
  // stage and one written in the cycle before its report.
  for (genvar index = 0; index < 2; index++) begin : g_lane
    logic written_ready, written_valid;
    landing_t written_in;

    assign written_in = '{
            ctx: lane_out[index].ctx,
            unit: lane_out[index].unit,
            done: lane_out[index].done,
            error: lane_out[index].error
        };

    assign spad_wr_valid_o[index] = lane_out_valid[index] && lane_out[index].write;
    assign spad_wr_o[index] = lane_out[index].req;
    assign lane_pop[index] = lane_out_valid[index] &&
        (lane_out[index].write ? spad_wr_ready_i[index] : written_count[index] == '0);
    assign written_push[index] = lane_pop[index] && lane_out[index].write;

    fn_fifo #(
        .WIDTH($bits(landing_t)),
        .DEPTH(WrittenDepth)
    ) u_written (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (written_push[index]),
        .in_ready_o (written_ready),
        .in_data_i  (written_in),
        .out_valid_o(written_valid),
        .out_ready_i(spad_wr_done_i[index]),
        .out_data_o (written_head[index]),
        .count_o    (written_count[index])
    );

    assign done_unit[index] = spad_wr_done_i[index] ? written_head[index].unit :
        lane_out[index].unit;
    assign done_error[index] = spad_wr_done_i[index] ? written_head[index].error :
        lane_out[index].error;

    `FN_ASSERT(written_room_a, written_push[index] |-> written_count[index] < WrittenCountW'(3))
    `FN_ASSERT(written_done_expected_a, spad_wr_done_i[index] |-> written_valid)
    `FN_ASSERT(written_ready_a, written_push[index] |-> written_ready)
  end

  assign lane_ready[0] = lane_pop[0];
  assign lane_ready[1] = lane_pop[1] && !use_align;
  assign align_ready   = lane_pop[1] && use_align;

  always_comb begin
    done_valid = '0;
    for (int index = 0; index < 2; index++) begin
      if (spad_wr_done_i[index]) begin
        done_valid[written_head[index].ctx][index] = written_head[index].done;
      end else begin
        done_valid[lane_out[index].ctx][index] = lane_pop[index] && !lane_out[index].write &&
            lane_out[index].done;
      end
    end
  end

  // Beats of each context taken by the scratchpad and not yet written keep the context busy
  fn_dma_ctx_count #(
      .PORTS(2),
      .MAX  (2 * WrittenDepth)
  ) u_unwritten (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (written_push),
      .push_ctx_i({lane_out[1].ctx, lane_out[0].ctx}),
      .pop_i     (spad_wr_done_i),
      .pop_ctx_i ({written_head[1].ctx, written_head[0].ctx}),
      .busy_o    (unwritten_busy)
  );

  // Program beats, manager 0 first
  logic prog_valid_q;
  prog_beat_t prog_q;

  assign prog_ready[0] = 1'b1;
  assign prog_ready[1] = !prog_valid[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_valid_q <= 1'b0;
    end else begin
      prog_valid_q <= |prog_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    prog_q <= prog_valid[0] ? prog_beat[0] : prog_beat[1];
  end

  assign prog_data_valid_o = prog_valid_q;
  assign prog_data_o = '{
          ctx: prog_q.ctx,
          index: prog_q.index,
          data: prog_q.data,
          error: prog_q.error
      };

  // Checks
  for (genvar index = 0; index < 2; index++) begin : g_lane_checks
    `FN_ASSERT_HANDSHAKE(lane_a, spad_wr_valid_o[index], spad_wr_ready_i[index], spad_wr_o[index])
  end
  `FN_ASSERT(issue_has_port_a, |port_issue |-> port_ready[issue_port])
  `FN_ASSERT_ONEHOT0(one_port_a, port_issue)
  `FN_ASSERT(weights_only_target_a, wb_landed[1] == '0)

endmodule
