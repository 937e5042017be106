// Rotation unit: ROTATE of n FP16 channel rows of eight tokens with up to two block-diagonal
// Hadamard passes, then per-token absmax INT8 quantization, one command at a time. A copy sweep
// writes the input to the work rows as FP32, each pass runs its blocks through the FWHT and the
// order-m stage back into work, and a final sweep quantizes work into dest.

`include "fn_assert.svh"

module fn_rot
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_fp_pkg::*;
  import fn_rot_pkg::*;
  import fn_rot_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,
    output logic cpl_valid_o,
    output cpl_t cpl_o,

    input  epoch_t   [NumCtx-1:0] epoch_i,
    input  logic     [NumCtx-1:0] abort_i,
    output logic     [NumCtx-1:0] busy_o,
    input  ctx_cfg_t [NumCtx-1:0] ctx_cfg_i,
    // Only the token counts are read, by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t    [NumCtx-1:0] step_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      [1:0] spad_rd_valid_o,
    input  logic      [1:0] spad_rd_ready_i,
    output spad_req_t [1:0] spad_rd_o,
    input  logic      [1:0] spad_rd_rsp_valid_i,
    input  spad_rsp_t [1:0] spad_rd_rsp_i,
    output logic      [1:0] spad_wr_valid_o,
    input  logic      [1:0] spad_wr_ready_i,
    output spad_req_t [1:0] spad_wr_o,
    input  logic      [1:0] spad_wr_done_i
);

  localparam int unsigned ReaderLanes = fn_vec_pkg::ReadLanes;
  localparam int unsigned WriterDepth = 32;
  // Reads in flight per lane: a read is answered three cycles after the scratchpad takes it, so
  // eight keep a lane busy every cycle
  localparam int unsigned ReadDepth = 8;
  localparam int unsigned WriterCountW = $clog2(WriterDepth + 1);
  localparam int unsigned ShiftBias = FP32_BIAS + FractionBits;

  typedef enum logic [4:0] {
    StateIdle,
    StateSetup,
    StateSpan,
    StateBounds,
    StateCopy,
    StateCopyDrain,
    StatePass,
    StateLoadInit,
    StateLoad,
    StateLoadWait,
    StateMixStart,
    StateMix,
    StatePassDrain,
    StateScale,
    StateScaleWait,
    StateQuant,
    StateQuantDrain,
    StateScaleWord,
    StateFinalDrain,
    StateComplete,
    StateAbort
  } state_e;

  state_e state_d, state_q;

  // Command
  rotate_ops_t ops_q;
  rot_cfg_t cfg_q;
  ctx_t ctx_q;
  epoch_t epoch_q;
  logic [ChannelW-1:0] count_q;
  logic alive_q, cmd_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      ctx_q   <= '0;
    end else begin
      alive_q <= 1'b1;
      if (cmd_take) begin
        ctx_q <= cmd_i.ctx;
      end
    end
  end

  assign cmd_ready_o = alive_q && state_q == StateIdle;
  assign cmd_take = cmd_valid_i && cmd_ready_o;

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      ops_q   <= rotate_ops_t'(cmd_i.operands);
      cfg_q   <= ctx_cfg_i[cmd_i.ctx].rot;
      epoch_q <= cmd_i.epoch;
      count_q <= ChannelW'(cmd_i.size_a);
    end
  end

  // Pass geometry
  logic [BlockRowW-1:0] upper_rows_q, lower_rows_q;
  logic [SpanW-1:0] upper_span_q, lower_span_q;
  logic [ChannelW-1:0] lower_start_q;
  logic upper_active_q, lower_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_active_q <= 1'b0;
      lower_active_q <= 1'b0;
    end else if (state_q == StateSetup) begin
      upper_active_q <= cfg_q.upper.blocks != '0;
      lower_active_q <= cfg_q.lower.blocks != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    case (state_q)
      StateSetup: begin
        upper_rows_q <= BlockRowW'(cfg_q.upper.m) << cfg_q.upper.k;
        lower_rows_q <= BlockRowW'(cfg_q.lower.m) << cfg_q.lower.k;
      end
      StateSpan: begin
        upper_span_q <= SpanW'(cfg_q.upper.blocks) * SpanW'(upper_rows_q);
        lower_span_q <= SpanW'(cfg_q.lower.blocks) * SpanW'(lower_rows_q);
      end
      StateBounds: begin
        lower_start_q <= lower_active_q ? ChannelW'(SpanW'(count_q) - lower_span_q) : count_q;
      end
      default: ;
    endcase
  end

  // Read issue
  logic abort_hit;
  logic [ChannelW-1:0] issue_index_q, issue_limit;
  logic group_valid, group_ready, group_fire;
  logic [ReaderLanes-1:0] group_lanes;
  tb_addr_t [ReaderLanes-1:0] group_addr;
  read_desc_t group_desc;
  logic issuing, issue_done;

  // Pass registers
  logic pass_lower_q;
  logic [1:0] passes_done_q;
  logic [2:0] k_q, k_next;
  logic [5:0] m_q;
  logic [BlockRowW-1:0] rows_q;
  logic [7:0] blocks_left_q;
  logic [ChannelW-1:0] block_start_q;
  logic [Tokens-1:0][7:0] block_exponent_q, exponent_upper, exponent_lower;
  logic signed [Tokens-1:0][9:0] shift_q;
  fp32_t factor_q;
  logic [OrderMax-1:0][OrderMax-1:0] hmat;

  assign hmat = pass_lower_q ? cfg_q.hmat_lower : cfg_q.hmat_upper;

  always_comb begin
    issuing = 1'b0;
    issue_limit = count_q >> 1;
    group_lanes = '0;
    group_addr = '0;
    group_desc = '{kind: KindCopy, channel: '0, last: 1'b0};
    case (state_q)
      StateCopy: begin
        issuing = 1'b1;
        group_lanes[0] = 1'b1;
        group_addr[0] = ops_q.src + tb_addr_t'(issue_index_q);
        group_desc.kind = KindCopy;
        group_desc.channel = issue_index_q << 1;
      end
      StateLoad: begin
        issuing = 1'b1;
        issue_limit = ChannelW'(rows_q >> 1);
        group_lanes[1:0] = 2'b11;
        group_addr[0] = ops_q.work + tb_addr_t'(block_start_q) + tb_addr_t'(issue_index_q << 1);
        group_addr[1] = group_addr[0] + 1'b1;
        group_desc.kind = KindLoad;
        group_desc.channel = block_start_q + (issue_index_q << 1);
      end
      StateQuant: begin
        issuing = 1'b1;
        group_lanes[1:0] = 2'b11;
        group_addr[0] = ops_q.work + tb_addr_t'(issue_index_q << 1);
        group_addr[1] = group_addr[0] + 1'b1;
        group_desc.kind = KindQuant;
        group_desc.channel = issue_index_q << 1;
      end
      default: ;
    endcase
    group_desc.last = issue_index_q == issue_limit - 1'b1;
  end

  assign group_valid = issuing && !abort_hit;
  assign group_fire  = group_valid && group_ready;
  assign issue_done  = group_fire && group_desc.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_index_q <= '0;
    end else if (!issuing) begin
      issue_index_q <= '0;
    end else if (group_fire) begin
      issue_index_q <= group_desc.last ? '0 : issue_index_q + 1'b1;
    end
  end

  // Read lanes
  logic read_valid, read_ready, reader_empty;
  logic [ReaderLanes-1:0] read_lanes;
  read_desc_t read_desc;
  word_t [ReaderLanes-1:0] read_data;
  logic [ReaderLanes-1:0] reader_spad_valid, reader_spad_ready, reader_rsp_valid;
  spad_req_t [ReaderLanes-1:0] reader_spad_req;
  spad_rsp_t [ReaderLanes-1:0] reader_rsp;

  assign reader_spad_ready = {2'b00, spad_rd_ready_i};
  assign reader_rsp_valid = {2'b00, spad_rd_rsp_valid_i};
  assign reader_rsp = {{2{spad_rsp_t'('0)}}, spad_rd_rsp_i};
  assign spad_rd_valid_o = reader_spad_valid[1:0];
  assign spad_rd_o = reader_spad_req[1:0];

  fn_vec_reader #(
      .DESC_W($bits(read_desc_t)),
      .DEPTH (ReadDepth)
  ) u_reader (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .group_valid_i(group_valid),
      .group_ready_o(group_ready),
      .group_lanes_i(group_lanes),
      .group_addr_i(group_addr),
      .group_desc_i(group_desc),
      .out_valid_o(read_valid),
      .out_ready_i(read_ready),
      .out_lanes_o(read_lanes),
      .out_desc_o(read_desc),
      .out_data_o(read_data),
      .empty_o(reader_empty),
      .spad_valid_o(reader_spad_valid),
      .spad_ready_i(reader_spad_ready),
      .spad_req_o(reader_spad_req),
      .spad_rsp_valid_i(reader_rsp_valid),
      .spad_rsp_i(reader_rsp)
  );

  // Output lane credit: every beat in the lanes has a writer entry waiting for it
  logic [WriterCountW-1:0] writer_free;
  logic [WriterCountW-1:0] inflight_q;
  logic post_valid, post_fire_out, credit, dropping;

  assign dropping = state_q == StateAbort;
  assign credit   = (inflight_q + 1'b1) < writer_free;

  // Read data: rows to load go to the FWHT, copy and quantize rows to the output lanes
  logic read_load, read_post;

  assign read_load  = read_valid && read_desc.kind == KindLoad;
  assign read_post  = read_valid && read_desc.kind != KindLoad;
  assign read_ready = dropping || read_desc.kind == KindLoad || credit;

  // Input conversion to block floating point
  logic convert_valid, convert_last, convert_busy;
  int_step_t convert_out;

  fn_rot_convert u_convert (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(dropping),
      .exponent_i(block_exponent_q),
      .in_valid_i(read_load),
      .in_last_i(read_desc.last),
      .in_i(read_data[StepRows-1:0]),
      .out_valid_o(convert_valid),
      .out_last_o(convert_last),
      .out_o(convert_out),
      .busy_o(convert_busy)
  );

  // FWHT and order-m stage
  logic fwht_clear, fwht_valid, fwht_idle;
  fwht_step_t fwht_out;
  logic mix_loaded, mix_start, mix_reads_done, mix_idle;
  logic mix_out_valid, mix_out_ready;
  acc_step_t mix_out;
  logic [BlockRowW-1:0] mix_out_row;

  assign fwht_clear = dropping || state_q == StateLoadInit;

  fn_rot_fwht u_fwht (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(fwht_clear),
      .k_i(k_q),
      .k_next_i(k_next),
      .in_valid_i(convert_valid),
      .in_last_i(convert_last),
      .in_i(convert_out),
      .out_valid_o(fwht_valid),
      .out_o(fwht_out),
      .idle_o(fwht_idle)
  );

  assign mix_start = state_q == StateMixStart && mix_idle;

  // The output buffer drains while the next block loads, so its rows keep their own block start
  logic [ChannelW-1:0] mix_block_start_q;

  always_ff @(posedge clk_i) begin
    if (mix_start) begin
      mix_block_start_q <= block_start_q;
    end
  end

  fn_rot_mix u_mix (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(dropping),
      .k_i(k_q),
      .m_i(m_q),
      .hmat_i(hmat),
      .rows_i(rows_q),
      .load_valid_i(fwht_valid),
      .load_i(fwht_out),
      .loaded_o(mix_loaded),
      .start_i(mix_start),
      .reads_done_o(mix_reads_done),
      .idle_o(mix_idle),
      .out_valid_o(mix_out_valid),
      .out_ready_i(mix_out_ready),
      .out_o(mix_out),
      .out_row_o(mix_out_row)
  );

  // Token lanes in use by the command's step, for the checks of the arithmetic units
  logic [Tokens-1:0] token_used;

  always_comb begin
    for (int token = 0; token < Tokens; token++) begin
      token_used[token] = 4'(token) < step_i[ctx_q].tokens;
    end
  end

  // Output lanes
  logic rotating, post_in_valid;
  source_e post_source;
  logic post_quant;
  fp32_t [Tokens-1:0] post_factor, inverse;
  logic signed [Tokens-1:0][9:0] post_shift;
  post_tag_t post_in_tag, post_tag;
  logic [StepValues-1:0][15:0] post_fp16;
  fp32_t [StepValues-1:0] post_fp32_in, post_fp32;
  logic signed [StepValues-1:0][7:0] post_int8;

  assign rotating = state_q inside {StatePass, StateLoadInit, StateLoad, StateLoadWait,
                                    StateMixStart, StateMix, StatePassDrain};
  assign mix_out_ready = credit && !dropping;

  // The lane settings are registered and change only while the lanes are empty, so an abort
  // keeps them for the beats still on their way out
  source_e source_d, source_q;

  always_comb begin
    source_d = SourceFp32;
    if (state_q inside {StateCopy, StateCopyDrain}) begin
      source_d = SourceFp16;
    end else if (rotating) begin
      source_d = SourceInt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= SourceFp16;
    end else if (inflight_q == '0 && !post_in_valid && !dropping) begin
      source_q <= source_d;
    end
  end

  always_comb begin
    post_source = source_q;
    post_quant  = post_source == SourceFp32;
    post_factor = inverse;
    post_shift  = shift_q;
    if (post_source == SourceFp16) begin
      post_factor = {Tokens{FpOne}};
      post_shift  = '0;
    end else if (post_source == SourceInt) begin
      post_factor = {Tokens{factor_q}};
    end
  end

  always_comb begin
    if (rotating) begin
      post_in_valid = mix_out_valid && mix_out_ready;
      post_in_tag   = '{kind: KindRotate, channel: mix_block_start_q + ChannelW'(mix_out_row)};
    end else begin
      post_in_valid = read_post && credit && !dropping;
      post_in_tag   = '{kind: read_desc.kind, channel: read_desc.channel};
    end
    for (int value = 0; value < StepValues; value++) begin
      post_fp16[value] = read_data[0][16*value+:16];
      post_fp32_in[value] = read_data[value/Tokens][32*(value%Tokens)+:32];
    end
  end

  fn_rot_post u_post (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .source_i(post_source),
      .quant_i(post_quant),
      .factor_i(post_factor),
      .shift_i(post_shift),
      .token_used_i(token_used),
      .valid_i(post_in_valid),
      .tag_i(post_in_tag),
      .int_i(mix_out),
      .fp16_i(post_fp16),
      .fp32_i(post_fp32_in),
      .valid_o(post_valid),
      .tag_o(post_tag),
      .fp32_o(post_fp32),
      .int8_o(post_int8)
  );

  assign post_fire_out = post_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + WriterCountW'(post_in_valid) - WriterCountW'(post_fire_out);
    end
  end

  // Exponent and maximum tracking on the way out
  fp32_t [Tokens-1:0] amax;

  fn_rot_track u_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(state_q == StateSetup),
      .drop_i(dropping),
      .upper_active_i(upper_active_q),
      .upper_span_i(upper_span_q),
      .lower_active_i(lower_active_q),
      .lower_start_i(lower_start_q),
      .pass_lower_i(pass_lower_q),
      .valid_i(post_valid),
      .tag_i(post_tag),
      .value_i(post_fp32),
      .exponent_upper_o(exponent_upper),
      .exponent_lower_o(exponent_lower),
      .amax_o(amax)
  );

  // Quantization scale
  logic scale_start, scale_busy;
  fp16_t [Tokens-1:0] token_scale;

  assign scale_start = state_q == StateScale;

  fn_vec_qscale u_scale (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(scale_start),
      .token_used_i(token_used),
      .amax_i(amax),
      .busy_o(scale_busy),
      .scale_o(token_scale),
      .inverse_o(inverse)
  );

  // Writer entries: two FP32 rows, four INT8 rows, or the scale word
  logic writer_valid, writer_empty, writer_flush;
  logic [1:0] writer_words;
  tb_addr_t [1:0] writer_addr;
  word_t [1:0] writer_data;
  logic [StepValues-1:0][7:0] quant_hold_q;
  logic quant_second;

  assign quant_second = post_tag.channel[1];

  always_ff @(posedge clk_i) begin
    if (post_valid && post_tag.kind == KindQuant && !quant_second) begin
      quant_hold_q <= post_int8;
    end
  end

  always_comb begin
    writer_valid = 1'b0;
    writer_words = 2'b00;
    writer_addr  = '0;
    writer_data  = '0;
    if (post_valid && !dropping) begin
      if (post_tag.kind == KindQuant) begin
        writer_valid   = quant_second;
        writer_words   = 2'b01;
        writer_addr[0] = ops_q.dest + tb_addr_t'(post_tag.channel >> 2);
        writer_data[0] = {post_int8, quant_hold_q};
      end else begin
        writer_valid   = 1'b1;
        writer_words   = 2'b11;
        writer_addr[0] = ops_q.work + tb_addr_t'(post_tag.channel);
        writer_addr[1] = writer_addr[0] + 1'b1;
        writer_data[0] = post_fp32[Tokens-1:0];
        writer_data[1] = post_fp32[StepValues-1:Tokens];
      end
    end else if (state_q == StateScaleWord) begin
      writer_valid   = 1'b1;
      writer_words   = 2'b01;
      writer_addr[0] = ops_q.dest + tb_addr_t'(count_q >> 2);
      writer_data[0] = {128'd0, token_scale};
    end
  end

  assign writer_flush = dropping;

  fn_vec_writer #(
      .DEPTH(WriterDepth)
  ) u_writer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(writer_flush),
      .in_valid_i(writer_valid),
      .in_words_i(writer_words),
      .in_addr_i(writer_addr),
      .in_data_i(writer_data),
      .free_o(writer_free),
      .empty_o(writer_empty),
      .spad_valid_o(spad_wr_valid_o),
      .spad_ready_i(spad_wr_ready_i),
      .spad_req_o(spad_wr_o),
      .spad_done_i(spad_wr_done_i)
  );

  // Pass setup
  logic [Tokens-1:0][7:0] next_exponent;
  logic next_lower;
  rot_pass_t next_pass;

  assign next_lower = passes_done_q[0] || !upper_active_q;
  assign next_pass = next_lower ? cfg_q.lower : cfg_q.upper;
  assign next_exponent = next_lower ? exponent_lower : exponent_upper;
  assign k_next = state_q == StatePass ? next_pass.k : k_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_lower_q  <= 1'b0;
      passes_done_q <= '0;
    end else if (state_q == StateSetup) begin
      pass_lower_q  <= 1'b0;
      passes_done_q <= '0;
    end else if (state_q == StatePass) begin
      pass_lower_q <= next_lower;
    end else if (state_q == StatePassDrain && state_d == StatePass) begin
      passes_done_q[pass_lower_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q <= 3'd1;
      m_q <= 6'd1;
      blocks_left_q <= '0;
    end else if (state_q == StatePass) begin
      k_q <= next_pass.k;
      m_q <= next_pass.m;
      blocks_left_q <= next_pass.blocks;
    end else if (state_q == StateMix && state_d == StateLoadInit) begin
      blocks_left_q <= blocks_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StatePass) begin
      rows_q <= next_lower ? lower_rows_q : upper_rows_q;
      block_start_q <= next_lower ? lower_start_q : '0;
      block_exponent_q <= next_exponent;
      factor_q <= FACTOR_TABLE[{next_pass.m[4:0]-5'd1, next_pass.k[0]}];
      for (int token = 0; token < Tokens; token++) begin
        shift_q[token] <= 10'(signed'({2'b00, next_exponent[token]})) - 10'(ShiftBias) -
            10'(next_pass.k >> 1);
      end
    end else if (state_q == StateMix && state_d == StateLoadInit) begin
      block_start_q <= block_start_q + ChannelW'(rows_q);
    end
  end

  // Command sequence
  logic settled, pass_drained;

  assign abort_hit = !(state_q inside {StateIdle, StateAbort}) &&
      (abort_i[ctx_q] || epoch_i[ctx_q] != epoch_q);
  assign pass_drained = mix_idle && reader_empty && inflight_q == '0 && writer_empty &&
      !convert_busy && fwht_idle;
  assign settled = reader_empty && inflight_q == '0 && writer_empty && !scale_busy;

  always_comb begin
    state_d = state_q;
    case (state_q)
      StateIdle: if (cmd_take) state_d = StateSetup;
      StateSetup: state_d = StateSpan;
      StateSpan: state_d = StateBounds;
      StateBounds: state_d = StateCopy;
      StateCopy: if (issue_done) state_d = StateCopyDrain;
      StateCopyDrain: if (reader_empty && inflight_q == '0 && writer_empty) state_d = StatePass;
      StatePass: begin
        if (!(upper_active_q && !passes_done_q[0]) && !(lower_active_q && !passes_done_q[1])) begin
          state_d = StateScale;
        end else begin
          state_d = StateLoadInit;
        end
      end
      StateLoadInit: state_d = StateLoad;
      StateLoad: if (issue_done) state_d = StateLoadWait;
      StateLoadWait: if (mix_loaded) state_d = StateMixStart;
      StateMixStart: if (mix_idle) state_d = StateMix;
      StateMix: begin
        if (mix_reads_done) begin
          state_d = blocks_left_q == 8'd1 ? StatePassDrain : StateLoadInit;
        end
      end
      StatePassDrain: if (pass_drained) state_d = StatePass;
      StateScale: state_d = StateScaleWait;
      StateScaleWait: if (!scale_busy) state_d = StateQuant;
      StateQuant: if (issue_done) state_d = StateQuantDrain;
      StateQuantDrain: if (reader_empty && inflight_q == '0) state_d = StateScaleWord;
      StateScaleWord: state_d = StateFinalDrain;
      StateFinalDrain: if (writer_empty) state_d = StateComplete;
      StateComplete: state_d = StateIdle;
      StateAbort: if (settled) state_d = StateIdle;
      default: state_d = StateIdle;
    endcase
    if (abort_hit) begin
      state_d = StateAbort;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // An abort in the completion cycle wins, so the context never sees a completion after it
  assign cpl_valid_o = state_q == StateComplete && !abort_hit;
  assign cpl_o = '{ctx: ctx_q, epoch: epoch_q};

  always_comb begin
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      busy_o[context_index] = state_q != StateIdle && ctx_q == ctx_t'(context_index);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{read_lanes, reader_spad_valid[3:2], reader_spad_req[3:2], cfg_q.n,
                    ops_q.reserved, ops_q.length, cmd_i.ext_addr, cmd_i.size_b, cmd_i.opcode};
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks
  `FN_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_i)
  `FN_ASSERT(one_command_a, cmd_take |-> state_q == StateIdle)
  `FN_ASSERT(cpl_when_busy_a, cpl_valid_o |-> busy_o != '0)
  `FN_ASSERT(credit_bound_a, inflight_q <= WriterCountW'(WriterDepth))
  `FN_ASSERT(writer_room_a, writer_valid |-> writer_free != '0)
  `FN_ASSERT(load_only_in_pass_a, fwht_valid |-> rotating || dropping)
  `FN_ASSERT(lane_source_settled_a, post_in_valid |-> source_q == source_d)
  `FN_ASSERT(length_even_a, state_q == StateCopy |-> count_q[5:0] == '0)

endmodule
