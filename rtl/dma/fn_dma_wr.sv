// Write side of the DMA. Store bursts of both contexts and history writes share the write manager,
// one AW per cycle, with up to 16 bursts waiting for their responses. Each W beat's TB word is read
// through the scratchpad read lane and shaped into a whole word, K slots with strobes or history
// entries, and a store completes once every burst of it has had an OKAY response.

`include "fn_assert.svh"

module fn_dma_wr
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output lp_wr_req_t m_axi_lpw_req_o,
    input  lp_wr_rsp_t m_axi_lpw_rsp_i,

    input  ctx_cfg_t [NumCtx-1:0] ctx_cfg_i,
    input  step_t    [NumCtx-1:0] step_i,
    input  epoch_t   [NumCtx-1:0] epoch_i,
    input  logic     [NumCtx-1:0] abort_i,
    output logic     [NumCtx-1:0] busy_o,

    input  logic [NumCtx-1:0] st_cmd_valid_i,
    output logic [NumCtx-1:0] st_cmd_ready_o,
    input  cmd_t [NumCtx-1:0] st_cmd_i,
    output logic [NumCtx-1:0] st_cpl_valid_o,
    output cpl_t [NumCtx-1:0] st_cpl_o,

    input  logic                           hist_valid_i,
    output logic                           hist_ready_o,
    input  wr_burst_t                      hist_i,
    input  word_t     [1:0]                hist_wdata_i,
    input  logic      [1:0][WordBytes-1:0] hist_wstrb_i,
    output logic                           hist_b_valid_o,
    output logic                           hist_b_error_o,
    output logic                           hist_b_part_o,

    output logic      spad_rd_valid_o,
    input  logic      spad_rd_ready_i,
    output spad_req_t spad_rd_o,
    input  logic      spad_rd_rsp_valid_i,
    input  spad_rsp_t spad_rd_rsp_i,

    output logic fault_valid_o,
    output fault_t fault_o,
    output logic [NumCtx-1:0] stale_error_o
);

  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceHist = 2;
  localparam int unsigned StoreUnits = 16;
  localparam int unsigned StoreUnitW = $clog2(StoreUnits);
  localparam int unsigned PlanDepth = 16;
  localparam int unsigned DataDepth = 8;
  localparam int unsigned DataCountW = $clog2(DataDepth + 1);

  // Sources
  logic [NumSources-1:0] source_valid, source_ready;
  wr_burst_t [NumSources-1:0] source;
  logic [NumCtx-1:0] gen_busy;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_gen
    fn_dma_wr_gen #(
        .CTX(1'(ctx))
    ) u_gen (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cmd_valid_i  (st_cmd_valid_i[ctx]),
        .cmd_ready_o  (st_cmd_ready_o[ctx]),
        .cmd_i        (st_cmd_i[ctx]),
        .step_i       (step_i[ctx]),
        .kv_cap_log2_i(ctx_cfg_i[ctx].kv_cap_log2),
        .abort_i      (abort_i[ctx]),
        .out_valid_o  (source_valid[ctx]),
        .out_ready_i  (source_ready[ctx]),
        .out_o        (source[ctx]),
        .busy_o       (gen_busy[ctx])
    );
  end

  assign source_valid[SourceHist] = hist_valid_i;
  assign source[SourceHist] = hist_i;
  assign hist_ready_o = source_ready[SourceHist];

  // Response trackers
  typedef struct packed {
    rd_client_e client;
    ctx_t ctx;
    epoch_t epoch;
    ext_addr_t addr;
    logic [StoreUnitW-1:0] unit;
    logic hist_part;
  } wr_tracker_t;

  logic [WriteSlots-1:0] valid_d, valid_q, stale_d, stale_q;
  wr_tracker_t [WriteSlots-1:0] tracker_q;
  logic [WriteSlotW-1:0] free_slot;
  logic any_free;

  always_comb begin
    free_slot = '0;
    any_free  = 1'b0;
    for (int slot = WriteSlots - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        free_slot = WriteSlotW'(slot);
        any_free  = 1'b1;
      end
    end
  end

  // Store order per context
  logic [NumCtx-1:0][StoreUnits-1:0] unit_done_q, unit_error_q, unit_stale_q, unit_last_q;
  epoch_t [NumCtx-1:0][StoreUnits-1:0] unit_epoch_q;
  logic [NumCtx-1:0][StoreUnitW-1:0] head_q, tail_q;
  logic [NumCtx-1:0][StoreUnitW:0] count_q;
  logic [NumCtx-1:0] failed_q;
  logic [NumCtx-1:0] unit_full;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_full
    assign unit_full[ctx] = count_q[ctx] == (StoreUnitW + 1)'(StoreUnits);
  end

  // Issue
  logic [NumSources-1:0] eligible, grant;
  logic [$clog2(NumSources)-1:0] grant_index;
  logic accept, aw_ready, plan_ready, issue_burst;
  wr_burst_t burst;

  always_comb begin
    for (int index = 0; index < NumSources; index++) begin
      eligible[index] = source_valid[index] &&
          (source[index].beats == '0 || (any_free && aw_ready && plan_ready));
      if (source[index].client == ClientData) begin
        eligible[index] = eligible[index] && !abort_i[source[index].ctx] &&
            !unit_full[source[index].ctx];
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
  assign burst = source[grant_index];
  assign issue_burst = accept && burst.beats != '0;

  // Address channel
  lp_ax_t aw;
  logic   aw_valid;

  always_comb begin
    aw = '0;
    aw.id.ctx = burst.ctx;
    aw.id.client = burst.client;
    aw.id.slot = free_slot;
    aw.addr = burst.addr;
    aw.len = 8'(burst.beats - 1'b1);
    aw.size = LpBeatSize;
    aw.burst = BurstIncr;
    aw.cache = AxCache;
    aw.prot = AxProt;
  end

  fn_skid #(
      .WIDTH($bits(lp_ax_t))
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_burst),
      .in_ready_o (aw_ready),
      .in_data_i  (aw),
      .out_valid_o(aw_valid),
      .out_ready_i(m_axi_lpw_rsp_i.aw_ready),
      .out_data_o (m_axi_lpw_req_o.aw)
  );

  assign m_axi_lpw_req_o.aw_valid = aw_valid;

  // Burst plans in AW order
  logic plan_valid, plan_pop;
  wr_burst_t plan;

  fn_fifo #(
      .WIDTH($bits(wr_burst_t)),
      .DEPTH(PlanDepth)
  ) u_plan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_burst),
      .in_ready_o (plan_ready),
      .in_data_i  (burst),
      .out_valid_o(plan_valid),
      .out_ready_i(plan_pop),
      .out_data_o (plan),
      .count_o    ()
  );

  // Beats: a TB read for each beat that needs one, under credit
  logic [BeatIndexW-1:0] beat_d, beat_q;
  logic needs_read, beat_go, meta_ready, read_credit;
  logic [DataCountW-1:0] reads_out_d, reads_out_q, data_count;
  wr_beat_t beat_meta;

  assign needs_read = plan.source != SourceHistory;
  assign read_credit = 32'(reads_out_q) + 32'(data_count) < DataDepth;
  assign spad_rd_valid_o = plan_valid && needs_read && read_credit && meta_ready;
  assign spad_rd_o = '{
          write: 1'b0,
          addr: SpadTbBase | spad_addr_t'(plan.tb_addr + tb_addr_t'(beat_q)),
          wdata: '0
      };
  assign beat_go = plan_valid && meta_ready &&
      (needs_read ? (read_credit && spad_rd_ready_i) : 1'b1);
  assign plan_pop = beat_go && beat_q == BeatIndexW'(plan.beats - 1'b1);

  always_comb begin
    beat_meta = '0;
    beat_meta.source = plan.source;
    beat_meta.byte_offset = plan.byte_offset;
    beat_meta.key_row = plan.key_row;
    beat_meta.first_lane = plan.first_lane;
    beat_meta.lanes = plan.lanes;
    beat_meta.hist_part = plan.hist_part;
    beat_meta.last = beat_q == BeatIndexW'(plan.beats - 1'b1);
  end

  always_comb begin
    beat_d = beat_q;
    if (beat_go) beat_d = plan_pop ? '0 : beat_q + 1'b1;
    reads_out_d = reads_out_q + DataCountW'(beat_go && needs_read) -
        DataCountW'(spad_rd_rsp_valid_i);
  end

  logic meta_valid, meta_pop;
  wr_beat_t meta;

  fn_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(PlanDepth)
  ) u_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_go),
      .in_ready_o (meta_ready),
      .in_data_i  (beat_meta),
      .out_valid_o(meta_valid),
      .out_ready_i(meta_pop),
      .out_data_o (meta),
      .count_o    ()
  );

  logic data_valid, data_pop;
  word_t data;

  fn_fifo #(
      .WIDTH(WordW),
      .DEPTH(DataDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (spad_rd_rsp_valid_i),
      .in_ready_o (),
      .in_data_i  (spad_rd_rsp_i.rdata),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data),
      .count_o    (data_count)
  );

  // Beat shaping
  logic w_ready, beat_ready;
  lp_w_t w_beat;

  assign beat_ready = meta_valid && (meta.source == SourceHistory || data_valid);
  assign meta_pop   = beat_ready && w_ready;
  assign data_pop   = meta_pop && meta.source != SourceHistory;

  always_comb begin
    logic [63:0] key_bytes;
    logic [ 7:0] lane_mask;
    w_beat = '0;
    w_beat.last = meta.last;
    key_bytes = '0;
    lane_mask = '0;
    case (meta.source)
      SourceKeys: begin
        key_bytes = data[64*meta.key_row+:64] >> {meta.first_lane, 3'd0};
        lane_mask = 8'((9'd1 << meta.lanes) - 1'b1);
        for (int lane = 0; lane < TokenLanes; lane++) begin
          if (!lane_mask[lane]) key_bytes[8*lane+:8] = '0;
        end
        w_beat.data = WordW'(key_bytes) << {meta.byte_offset, 3'd0};
        w_beat.strb = WordBytes'(lane_mask) << meta.byte_offset;
      end
      SourceHistory: begin
        w_beat.data = hist_wdata_i[meta.hist_part];
        w_beat.strb = hist_wstrb_i[meta.hist_part];
      end
      default: begin
        w_beat.data = data;
        w_beat.strb = '1;
      end
    endcase
  end

  fn_skid #(
      .WIDTH($bits(lp_w_t))
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_ready),
      .in_ready_o (w_ready),
      .in_data_i  (w_beat),
      .out_valid_o(m_axi_lpw_req_o.w_valid),
      .out_ready_i(m_axi_lpw_rsp_i.w_ready),
      .out_data_o (m_axi_lpw_req_o.w)
  );

  // Responses
  lp_b_t b;
  wr_tracker_t b_entry;
  logic b_take, b_error, b_stale;

  assign b = m_axi_lpw_rsp_i.b;
  // Responses are taken once the out-of-reset flag is set, never in reset
  logic b_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_enable_q <= 1'b0;
    end else begin
      b_enable_q <= 1'b1;
    end
  end

  assign b_take = m_axi_lpw_rsp_i.b_valid && m_axi_lpw_req_o.b_ready;
  assign m_axi_lpw_req_o.b_ready = b_enable_q;
  assign b_entry = tracker_q[b.id.slot];
  assign b_error = resp_error(b.resp);
  assign b_stale = b_entry.client == ClientData &&
      (stale_q[b.id.slot] || epoch_i[b_entry.ctx] != b_entry.epoch);

  assign hist_b_valid_o = b_take && b_entry.client == ClientHistory;
  assign hist_b_error_o = b_error;
  assign hist_b_part_o = b_entry.hist_part;

  always_comb begin
    valid_d = valid_q;
    stale_d = stale_q;
    if (b_take) valid_d[b.id.slot] = 1'b0;
    for (int slot = 0; slot < WriteSlots; slot++) begin
      if (valid_q[slot] && tracker_q[slot].client == ClientData && abort_i[tracker_q[slot].ctx])
        stale_d[slot] = 1'b1;
    end
    if (issue_burst) begin
      valid_d[free_slot] = 1'b1;
      stale_d[free_slot] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      stale_q <= '0;
      beat_q <= '0;
      reads_out_q <= '0;
    end else begin
      valid_q <= valid_d;
      stale_q <= stale_d;
      beat_q <= beat_d;
      reads_out_q <= reads_out_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_burst) begin
      tracker_q[free_slot] <= '{
          client: burst.client,
          ctx: burst.ctx,
          epoch: burst.epoch,
          addr: burst.addr,
          unit: tail_q[burst.ctx],
          hist_part: burst.hist_part
      };
    end
  end

  // Store order and completion
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_order
    logic alloc, retire, done_now, cpl_valid_q;
    logic [StoreUnits-1:0] done_d, error_d, stale_units_d;
    logic   failed_d;
    epoch_t cpl_epoch_q;

    assign alloc = accept && burst.client == ClientData && burst.ctx == 1'(ctx);
    assign done_now = b_take && b_entry.client == ClientData && b_entry.ctx == 1'(ctx);
    assign retire = count_q[ctx] != '0 && unit_done_q[ctx][head_q[ctx]];

    always_comb begin
      done_d = unit_done_q[ctx];
      error_d = unit_error_q[ctx];
      stale_units_d = unit_stale_q[ctx];
      failed_d = failed_q[ctx];
      if (done_now) begin
        done_d[b_entry.unit]  = 1'b1;
        error_d[b_entry.unit] = b_error;
      end
      if (retire && !unit_stale_q[ctx][head_q[ctx]]) begin
        failed_d = (failed_q[ctx] || unit_error_q[ctx][head_q[ctx]]) &&
            !unit_last_q[ctx][head_q[ctx]];
      end
      if (abort_i[ctx]) begin
        stale_units_d = '1;
        failed_d = 1'b0;
      end
      if (alloc) begin
        done_d[tail_q[ctx]] = burst.beats == '0;
        error_d[tail_q[ctx]] = 1'b0;
        stale_units_d[tail_q[ctx]] = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unit_done_q[ctx] <= '0;
        unit_error_q[ctx] <= '0;
        unit_stale_q[ctx] <= '0;
        head_q[ctx] <= '0;
        tail_q[ctx] <= '0;
        count_q[ctx] <= '0;
        failed_q[ctx] <= 1'b0;
        cpl_valid_q <= 1'b0;
      end else begin
        unit_done_q[ctx] <= done_d;
        unit_error_q[ctx] <= error_d;
        unit_stale_q[ctx] <= stale_units_d;
        failed_q[ctx] <= failed_d;
        head_q[ctx] <= head_q[ctx] + StoreUnitW'(retire);
        tail_q[ctx] <= tail_q[ctx] + StoreUnitW'(alloc);
        count_q[ctx] <= count_q[ctx] + (StoreUnitW + 1)'(alloc) - (StoreUnitW + 1)'(retire);
        cpl_valid_q <= retire && !unit_stale_q[ctx][head_q[ctx]] && unit_last_q[ctx][head_q[ctx]] &&
            !failed_q[ctx] && !unit_error_q[ctx][head_q[ctx]];
      end
    end

    always_ff @(posedge clk_i) begin
      cpl_epoch_q <= unit_epoch_q[ctx][head_q[ctx]];
      if (alloc) begin
        unit_last_q[ctx][tail_q[ctx]]  <= burst.unit_last;
        unit_epoch_q[ctx][tail_q[ctx]] <= burst.epoch;
      end
    end

    assign st_cpl_valid_o[ctx] = cpl_valid_q;
    assign st_cpl_o[ctx] = '{ctx: 1'(ctx), epoch: cpl_epoch_q};

    // Started bursts keep the context busy until answered, even after an abort
    always_comb begin
      busy_o[ctx] = gen_busy[ctx] || (count_q[ctx] != '0 && !unit_stale_q[ctx][tail_q[ctx]-1'b1]);
      for (int slot = 0; slot < WriteSlots; slot++) begin
        if (valid_q[slot] && tracker_q[slot].client == ClientData && tracker_q[slot].ctx == 1'(ctx))
          busy_o[ctx] = 1'b1;
      end
    end
  end

  // Errors
  logic fault_valid_q;
  logic [NumCtx-1:0] stale_error_q;
  fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      stale_error_q <= '0;
    end else begin
      fault_valid_q <= b_take && b_entry.client == ClientData && !b_stale && b_error;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        stale_error_q[ctx] <= b_take && b_entry.client == ClientData && b_stale && b_error &&
            b_entry.ctx == ctx_t'(ctx);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fault_q <= '{
        ctx: b_entry.ctx,
        epoch: b_entry.epoch,
        cause: resp_cause(b.resp),
        addr: b_entry.addr
    };
  end

  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;
  assign stale_error_o = stale_error_q;

  // Checks
  `FN_ASSERT(b_has_tracker_a, m_axi_lpw_rsp_i.b_valid |-> valid_q[b.id.slot])
  `FN_ASSERT(b_id_matches_a,
             m_axi_lpw_rsp_i.b_valid |-> b.id.ctx == b_entry.ctx && b.id.client == b_entry.client)
  `FN_ASSERT(read_credit_kept_a, reads_out_q + data_count <= DataCountW'(DataDepth))
  `FN_ASSERT(data_fifo_never_full_a, spad_rd_rsp_valid_i |-> data_count < DataCountW'(DataDepth))
  `FN_ASSERT_KNOWN(b_valid_known_a, m_axi_lpw_rsp_i.b_valid)
  `FN_COVER(two_piece_keys_c, issue_burst && burst.source == SourceKeys && burst.first_lane != '0)

endmodule
