// Speculation controller against models of the scheduler, the tensor drain and the history client
module tb_fn_spec;

  import fn_pkg::*;
  import fn_regs_pkg::*;
  import spec_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 12_000_000;
  localparam int unsigned BigVocabulary = 131072;
  localparam int unsigned CommitWindow = 8;
  localparam int Target = 0;
  localparam int Draft = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT
  run_cfg_t run_cfg;
  logic run_start, run_stop;
  logic [NumCtx-1:0][31:0] kv_seed_len;
  logic [NumCtx-1:0] bank_valid;
  logic launch_valid, launch_ready;
  launch_t launch;
  logic end_valid;
  ctx_t end_ctx;
  logic [NumCtx-1:0] squash_req, squash_done, fault_abort, retry_allowed, parked;
  logic cmd_valid, cmd_ready;
  cmd_t cmd;
  logic cpl_valid;
  cpl_t cpl;
  epoch_t [NumCtx-1:0] epoch;
  logic argmax_valid;
  argmax_upd_t argmax;
  logic hist_req_valid, hist_req_ready;
  hist_req_t hist_req;
  logic hist_rsp_valid;
  hist_rsp_t hist_rsp;
  logic run_active, run_done;
  logic [31:0] committed, generated;
  logic [NumCtx-1:0][31:0] kv_len;
  logic token_commit;
  logic [3:0] accepted, rejected;
  logic squash_event;

  fn_spec dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .run_cfg_i         (run_cfg),
      .run_start_i       (run_start),
      .run_stop_i        (run_stop),
      .kv_seed_len_i     (kv_seed_len),
      .bank_valid_i      (bank_valid),
      .draft_load_start_i(1'b0),
      .draft_load_done_i (1'b0),
      .draft_load_error_i(1'b0),
      .draft_cap_log2_i  (4'd6),
      .launch_valid_o    (launch_valid),
      .launch_ready_i    (launch_ready),
      .launch_o          (launch),
      .end_valid_i       (end_valid),
      .end_ctx_i         (end_ctx),
      .squash_req_o      (squash_req),
      .squash_done_i     (squash_done),
      .fault_abort_i     (fault_abort),
      .retry_allowed_i   (retry_allowed),
      .parked_o          (parked),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .cpl_valid_o       (cpl_valid),
      .cpl_o             (cpl),
      .epoch_i           (epoch),
      .argmax_valid_i    (argmax_valid),
      .argmax_i          (argmax),
      .hist_req_valid_o  (hist_req_valid),
      .hist_req_ready_i  (hist_req_ready),
      .hist_req_o        (hist_req),
      .hist_rsp_valid_i  (hist_rsp_valid),
      .hist_rsp_i        (hist_rsp),
      .run_active_o      (run_active),
      .run_done_o        (run_done),
      .committed_o       (committed),
      .generated_o       (generated),
      .kv_len_o          (kv_len),
      .token_commit_o    (token_commit),
      .accepted_o        (accepted),
      .rejected_o        (rejected),
      .squash_event_o    (squash_event)
  );

  // Test settings
  int runs;
  int stop_deadline;
  bit commit_due = 1'b0;
  bit cmd_dropped = 1'b0;
  bit big;
  int fault_rate;
  int hist_error_percent;
  bit mode_change;
  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Per-run settings
  int vocabulary;
  int unsigned salt;
  int eos_rate;
  int accept_percent;
  int prompt_len;
  int ring_log2;
  bit run_faults;
  bit run_stop_planned;
  int run_stop_at;
  int run_cycles;
  int parked_cycles;

  // RUN_CFG changes during a run
  typedef enum {
    ChangeNone,
    ChangeAfterReject,
    ChangeModeMidRound,
    ChangeDepthMidRound
  } change_e;

  change_e change;
  int change_phase;
  int change_done_phase;
  int miss_position;
  int clamp_length;
  int catch_up_next;
  int return_lt;
  bit hold_draft_end;
  bit cfg_pending = 1'b0;
  spec_mode_e cfg_mode;
  logic [2:0] cfg_depth;

  // The host's register writes land between clock edges, so the controller and the model both
  // see them from the next edge on
  always @(negedge clk) begin
    if (cfg_pending) begin
      run_cfg.mode  = cfg_mode;
      run_cfg.depth = cfg_depth;
      cfg_pending   = 1'b0;
    end
  end

  function automatic void request_cfg(spec_mode_e mode, int depth);
    cfg_pending = 1'b1;
    cfg_mode = mode;
    cfg_depth = 3'(depth);
  endfunction

  // Token oracle: the target's next token depends on the position and the input token only, so
  // the token stream is fixed by the prompt whatever the mode, the depth or the faults.
  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c);
    int unsigned h;
    h = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15) * 32'h85EB_CA77 ^ c * 32'hC2B2_AE3D;
    h ^= h >> 15;
    h *= 32'h2C1B_3C6D;
    h ^= h >> 12;
    h *= 32'h297A_2D39;
    h ^= h >> 15;
    return h;
  endfunction

  function automatic token_t target_next(int unsigned position, token_t token);
    int unsigned h;
    h = mix(position, 32'(token), salt);
    if (eos_rate != 0 && (h >> 8) % eos_rate == 0) return run_cfg.eos_id;
    return token_t'(h % vocabulary);
  endfunction

  function automatic token_t draft_next(int unsigned position, token_t token);
    int unsigned h;
    h = mix(position, 32'(token), salt ^ 32'h5BD1_E995);
    if (int'(position) == miss_position) h = 32'hFFFF_FFFF;
    else if (h % 100 < accept_percent) return target_next(position, token);
    return token_t'((32'(target_next(position, token)) + 1 + (h >> 16) % 5) % vocabulary);
  endfunction

  token_t stream[$];

  function automatic token_t stream_at(int index);
    while (stream.size() <= index) begin
      stream.push_back(target_next(stream.size() - 1, stream[stream.size()-1]));
    end
    return stream[index];
  endfunction

  // History ring of the DMA model
  logic [31:0] memory[int];

  function automatic int ring_mask();
    return (1 << ring_log2) - 1;
  endfunction

  // Controller model, written from the specification
  typedef enum {
    KindPrompt,
    KindDecode,
    KindCatchUp,
    KindDraft
  } kind_e;

  bit m_active;
  bit m_stopping;
  bit m_stop_written;
  int m_late_launches[NumCtx];
  int m_lt;
  int m_gen;
  token_t m_c;
  bit m_prompt_done;
  int m_v;
  int m_j;
  bit m_round;
  int m_k;
  token_t m_d[MaxDraftDepth];
  bit m_draft_stale;
  bit m_step_active[NumCtx];
  step_t m_step[NumCtx];
  kind_e m_kind[NumCtx];
  bit m_abort[NumCtx];
  bit m_parked[NumCtx];
  bit m_draft_faulted;
  int m_expect_parked[NumCtx];

  // Draft KV cache: the input token each position was last written with, or -1 when an aborted
  // step may have left it half written
  int m_draft_kv[int];

  // Pending commit
  bit pc_valid;
  int pc_entry;
  int pc_count;
  token_t pc_tokens[TokenLanes];
  int pc_written;
  int pc_in_flight;
  int pc_lt;
  int pc_gen;
  token_t pc_c;
  bit pc_stop;
  int pc_accepted;
  int pc_depth;
  int expect_commit;
  int e_lt, e_gen, e_accepted, e_rejected;

  // Statistics
  int stat_runs, stat_launches, stat_verifies, stat_accepted, stat_commits, stat_faults;
  int stat_parks, stat_hist_errors, stat_wraps, stat_eos_stops, stat_limit_stops, stat_user_stops;
  int stat_catch_up, stat_ignored_starts;

  function automatic int limit_now();
    return m_prompt_done ? m_lt : prompt_len;
  endfunction

  function automatic bit sequential_now();
    return run_cfg.mode == ModeSequential;
  endfunction

  function automatic bit draft_usable();
    return bank_valid[Draft] && !m_parked[Draft] && !m_abort[Draft];
  endfunction

  function automatic void check_tokens(string what, step_t step, int first, int count);
    for (int lane = 0; lane < count; lane++) begin
      if (step.token_ids[lane] != stream_at(first + lane)) begin
        fail($sformatf(
             "%s: lane %0d token %0d, history %0d",
             what,
             lane,
             step.token_ids[lane],
             stream_at(
                 first + lane
             )
             ));
      end
    end
  endfunction

  // A draft step attends to every position below its own. Those at or below Lt must hold the
  // committed tokens and those above it the drafts of the current round.
  function automatic void check_draft_kv(step_t step);
    int history_end;
    history_end = m_prompt_done ? m_lt + 1 : prompt_len;
    for (int position = 0; position < int'(step.position); position++) begin
      int expected;
      if (position < history_end) expected = int'(stream_at(position));
      else if (m_round && position - history_end < m_j) expected = int'(m_d[position-history_end]);
      else expected = -1;
      if (!m_draft_kv.exists(position)) begin
        if (position >= int'(kv_seed_len[Draft])) begin
          fail($sformatf(
               "draft step at %0d attends to position %0d, never written", step.position, position
               ));
          return;
        end
      end else if (expected < 0 || m_draft_kv[position] != expected) begin
        fail($sformatf(
             "draft step at %0d attends to position %0d written with token %0d, expected %0d",
             step.position,
             position,
             m_draft_kv[position],
             expected
             ));
        return;
      end
    end
  endfunction

  function automatic void model_launch(int ctx, step_t step);
    stat_launches++;
    if (!m_active) fail("launch outside a run");
    if (m_abort[ctx] || m_parked[ctx])
      fail($sformatf("launch of ctx %0d while aborting or parked", ctx));
    if (m_step_active[ctx]) fail($sformatf("second launch of ctx %0d", ctx));
    if (step.floor != '0) fail("window floor is not zero");
    if (m_stopping) begin
      if (m_stop_written && m_late_launches[ctx] > 0) m_late_launches[ctx]--;
      else fail($sformatf("launch of ctx %0d after the run stopped", ctx));
    end

    if (ctx == Target) begin
      if (int'(step.position) != m_lt)
        fail($sformatf("target at %0d, committed %0d", step.position, m_lt));
      if (!m_prompt_done) begin
        int expected;
        expected = prompt_len - m_lt < 8 ? prompt_len - m_lt : 8;
        m_kind[ctx] = KindPrompt;
        if (int'(step.tokens) != expected)
          fail($sformatf("prompt step of %0d tokens, expected %0d", step.tokens, expected));
        check_tokens("prompt step", step, m_lt, int'(step.tokens));
      end else begin
        m_kind[ctx] = KindDecode;
        if (step.token_ids[0] != m_c)
          fail($sformatf("decode input %0d, expected %0d", step.token_ids[0], m_c));
        if (step.tokens == 4'd1) begin
          if (sequential_now() && draft_usable() && !m_draft_faulted)
            fail("target-only step in sequential mode with a healthy draft");
        end else begin
          stat_verifies++;
          if (!sequential_now()) fail("verify step outside sequential mode");
          if (!m_round || m_j != m_k || int'(step.tokens) != m_k + 1)
            fail($sformatf("verify of %0d tokens with %0d of %0d drafts", step.tokens, m_j, m_k));
          for (int lane = 1; lane < int'(step.tokens) && lane <= MaxDraftDepth; lane++) begin
            if (step.token_ids[lane] != m_d[lane-1])
              fail($sformatf(
                   "verify lane %0d carries %0d, draft was %0d",
                   lane,
                   step.token_ids[lane],
                   m_d[lane-1]
                   ));
          end
        end
      end
    end else begin
      int limit;
      limit = limit_now();
      if (!sequential_now()) fail("draft launch outside sequential mode");
      if (int'(step.position) > m_v)
        fail($sformatf("draft step at %0d past its valid length %0d", step.position, m_v));
      check_draft_kv(step);
      if (m_v < limit) begin
        int most;
        most = limit - m_v < 8 ? limit - m_v : 8;
        m_kind[ctx] = KindCatchUp;
        stat_catch_up++;
        if (int'(step.position) != m_v)
          fail($sformatf("catch-up at %0d, valid length %0d", step.position, m_v));
        if (step.tokens == '0 || int'(step.tokens) > most)
          fail($sformatf("catch-up of %0d tokens, at most %0d", step.tokens, most));
        check_tokens("catch-up step", step, m_v, int'(step.tokens));
      end else begin
        m_kind[ctx] = KindDraft;
        if (!m_prompt_done) fail("draft step before the first token");
        if (!m_round) begin
          m_round = 1'b1;
          m_k = run_cfg.depth == 0 ? 1 : int'(run_cfg.depth);
          m_j = 0;
        end
        if (m_j >= m_k) fail("draft step past the depth");
        if (int'(step.position) != m_lt + m_j)
          fail($sformatf("draft step at %0d, expected %0d", step.position, m_lt + m_j));
        if (step.tokens != 4'd1) fail("draft step of more than one token");
        if (step.token_ids[0] != (m_j == 0 ? m_c : m_d[m_j-1]))
          fail("draft step input is not the last draft");
      end
      m_draft_stale = 1'b0;
    end
    m_step_active[ctx] = 1'b1;
    m_step[ctx] = step;
  endfunction

  // The argmax each step must produce in its lanes
  function automatic token_t wanted_token(int ctx, step_t step, int lane);
    if (lane >= int'(step.tokens)) return token_t'($urandom_range(vocabulary - 1, 0));
    if (ctx == Target) return target_next(step.position + lane, step.token_ids[lane]);
    return draft_next(step.position + lane, step.token_ids[lane]);
  endfunction

  function automatic void model_retire(int ctx);
    step_t step;
    step = m_step[ctx];
    m_step_active[ctx] = 1'b0;
    if (ctx == Draft) begin
      for (int lane = 0; lane < int'(step.tokens); lane++) begin
        m_draft_kv[int'(step.position)+lane] = int'(step.token_ids[lane]);
      end
      if (m_draft_stale) return;
      if (m_kind[ctx] == KindCatchUp) begin
        m_v = step.position + step.tokens;
      end else begin
        m_d[m_j] = draft_next(step.position, step.token_ids[0]);
        m_j++;
        m_v = step.position + 1;
      end
      return;
    end

    if (m_kind[ctx] == KindPrompt && int'(step.position) + int'(step.tokens) < prompt_len) begin
      m_lt = step.position + step.tokens;
      return;
    end

    begin
      token_t results[TokenLanes];
      token_t candidates[TokenLanes];
      int offered, room, count, first_eos;
      for (int lane = 0; lane < int'(step.tokens); lane++) begin
        results[lane] = target_next(step.position + lane, step.token_ids[lane]);
      end
      pc_accepted = 0;
      pc_depth = 0;
      if (m_kind[ctx] == KindPrompt) begin
        candidates[0] = results[step.tokens-1];
        offered = 1;
        pc_entry = step.position + step.tokens;
      end else begin
        pc_depth = step.tokens - 1;
        while (pc_accepted < pc_depth && step.token_ids[pc_accepted+1] == results[pc_accepted])
        pc_accepted++;
        for (int lane = 0; lane <= pc_accepted; lane++) candidates[lane] = results[lane];
        offered  = pc_accepted + 1;
        pc_entry = step.position + 1;
      end
      if (run_cfg.max_tokens == 0) room = 8;
      else if (longint'(run_cfg.max_tokens) <= longint'(m_gen)) room = 0;
      else room = run_cfg.max_tokens - m_gen < 8 ? run_cfg.max_tokens - m_gen : 8;
      first_eos = TokenLanes + 1;
      for (int lane = offered - 1; lane >= 0; lane--) begin
        if (run_cfg.eos_enable && candidates[lane] == run_cfg.eos_id) first_eos = lane + 1;
      end
      count = offered;
      if (room < count) count = room;
      if (first_eos < count) count = first_eos;

      for (int lane = 0; lane < count; lane++) begin
        if (candidates[lane] != stream_at(pc_entry + lane))
          fail($sformatf(
               "model: candidate %0d is %0d, the token stream has %0d",
               lane,
               candidates[lane],
               stream_at(
                   pc_entry + lane
               )
               ));
        pc_tokens[lane] = candidates[lane];
      end
      if (count == 0) begin
        m_stopping = 1'b1;
        stat_limit_stops++;
        return;
      end
      pc_valid = 1'b1;
      pc_count = count;
      pc_written = 0;
      pc_in_flight = 0;
      pc_lt = pc_entry + count - 1;
      pc_gen = m_gen + count;
      pc_c = candidates[count-1];
      pc_stop = (run_cfg.max_tokens != 0 && pc_gen >= int'(run_cfg.max_tokens))
          || (run_cfg.eos_enable && first_eos <= count);
    end
  endfunction

  function automatic void model_commit();
    m_lt = pc_lt;
    m_gen = pc_gen;
    m_c = pc_c;
    m_prompt_done = 1'b1;
    if (pc_stop) begin
      if (!m_stopping) begin
        if (run_cfg.eos_enable && pc_c == run_cfg.eos_id) stat_eos_stops++;
        else stat_limit_stops++;
      end
      m_stopping = 1'b1;
    end
    if (m_v > m_lt) m_v = m_lt;
    m_j = 0;
    m_round = 1'b0;
    if (m_step_active[Draft] && m_kind[Draft] == KindDraft) m_draft_stale = 1'b1;
    pc_valid = 1'b0;
    stat_commits++;
    if (pc_depth != 0) stat_accepted += pc_accepted;
    expect_commit = CommitWindow;
    e_lt = m_lt;
    e_gen = m_gen;
    e_accepted = pc_depth != 0 ? pc_accepted : 0;
    e_rejected = pc_depth != 0 ? pc_depth - pc_accepted : 0;
  endfunction

  function automatic void model_abort(int ctx);
    if (ctx == Draft && m_step_active[ctx]) begin
      for (int lane = 0; lane < int'(m_step[ctx].tokens); lane++) begin
        m_draft_kv[int'(m_step[ctx].position)+lane] = -1;
      end
    end
    m_abort[ctx] = 1'b1;
    m_step_active[ctx] = 1'b0;
    if (ctx == Draft) begin
      m_j = 0;
      m_round = 1'b0;
      if (m_v > limit_now()) m_v = limit_now();
      m_draft_faulted = 1'b1;
    end
  endfunction

  // Scheduler model: runs each launched step as beats, a HANDOFF and an END
  typedef enum {
    SchedIdle,
    SchedDelay,
    SchedBeats,
    SchedHandoff,
    SchedWaitCpl,
    SchedEnd
  } sched_e;

  sched_e s_phase[NumCtx];
  int s_delay[NumCtx];
  step_t s_step[NumCtx];
  int s_tiles[NumCtx][$];
  int s_tile_index[NumCtx];
  int s_tile_offset[NumCtx];
  token_t s_wanted[NumCtx][TokenLanes];
  fp32_bits_t s_peak[NumCtx][TokenLanes];
  lane_max_t s_model[NumCtx][TokenLanes];
  int s_stale_beats[NumCtx];
  epoch_t s_stale_epoch[NumCtx];
  int s_cmd_owner;
  int abort_timer[NumCtx];
  bit abort_retry[NumCtx];

  function automatic void sched_start(int ctx, step_t step);
    s_step[ctx]  = step;
    s_phase[ctx] = SchedDelay;
    s_delay[ctx] = $urandom_range(12, 0);
    tile_order(vocabulary, $urandom_range(1, 0), s_tiles[ctx]);
    s_tile_index[ctx]  = 0;
    s_tile_offset[ctx] = 0;
    for (int lane = 0; lane < TokenLanes; lane++) begin
      s_wanted[ctx][lane] = wanted_token(ctx, step, lane);
      s_peak[ctx][lane]   = random_peak();
      lane_clear(s_model[ctx][lane]);
    end
  endfunction

  function automatic argmax_upd_t sched_beat(int ctx);
    argmax_upd_t beat;
    int channel;
    channel = s_tiles[ctx][s_tile_index[ctx]] * TileChannels + s_tile_offset[ctx];
    beat.ctx = ctx_t'(ctx);
    beat.epoch = epoch[ctx];
    beat.channel = size_t'(channel);
    for (int lane = 0; lane < TokenLanes; lane++) begin
      beat.logits[lane] = logit_for(s_peak[ctx][lane], s_wanted[ctx][lane], channel, 2);
      lane_fold(s_model[ctx][lane], beat.logits[lane], channel);
    end
    s_tile_offset[ctx]++;
    if (s_tile_offset[ctx] == TileChannels || channel + 1 == vocabulary) begin
      s_tile_offset[ctx] = 0;
      s_tile_index[ctx]++;
    end
    return beat;
  endfunction

  function automatic void sched_kill(int ctx);
    if (s_phase[ctx] == SchedBeats || s_phase[ctx] == SchedDelay) begin
      s_stale_beats[ctx] = $urandom_range(4, 0);
      s_stale_epoch[ctx] = epoch[ctx];
    end
    s_phase[ctx] = SchedIdle;
  endfunction

  // History client model
  bit h_busy;
  int h_last_end;
  int h_timer;
  hist_rsp_t h_rsp;
  bit h_commit_part;
  int h_part_count;

  function automatic void hist_accept(hist_req_t request);
    int offset, index, count;
    offset = request.addr < run_cfg.hist_base ? -1 : int'(request.addr - run_cfg.hist_base);
    index  = offset >>> 2;
    count  = int'(request.count);
    if (h_busy) fail("second history request while one is outstanding");
    if (offset % 4 != 0 || offset < 0 || index > ring_mask())
      fail($sformatf("history address %0h outside the ring", request.addr));
    if (count < 1 || count > 8) fail($sformatf("history request of %0d entries", count));
    if (index + count > ring_mask() + 1) fail("history request runs past the end of the ring");
    if (index == 0 && h_last_end == ring_mask() + 1) stat_wraps++;
    h_last_end = index + count;
    h_busy = 1'b1;
    h_timer = $urandom_range(20, 1);
    h_rsp = '0;
    h_rsp.write = request.write;
    h_rsp.error = $urandom_range(99, 0) < hist_error_percent;
    h_commit_part = 1'b0;
    if (request.write) begin
      if (!pc_valid) begin
        fail("history write without a commit due");
      end else begin
        int first;
        first = pc_entry + pc_written + pc_in_flight;
        if (index != (first & ring_mask()))
          fail($sformatf("history write at entry %0d, expected %0d", index, first & ring_mask()));
        if (pc_written + pc_in_flight + count > pc_count)
          fail("history write of more tokens than the commit");
        for (int lane = 0; lane < count && lane < 8; lane++) begin
          if (request.data[lane] != 32'(stream_at(first + lane)))
            fail($sformatf(
                 "history write entry %0d holds %0h, expected %0h",
                 first + lane,
                 request.data[lane],
                 stream_at(
                     first + lane
                 )
                 ));
        end
        pc_in_flight += count;
        h_commit_part = 1'b1;
        h_part_count  = count;
        if (!h_rsp.error) begin
          for (int lane = 0; lane < count; lane++)
          memory[(index+lane)&ring_mask()] = request.data[lane];
        end
      end
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        h_rsp.data[lane] = lane < count ? memory[(index+lane)&ring_mask()] : $urandom;
      end
    end
    if (h_rsp.error) stat_hist_errors++;
  endfunction

  function automatic void hist_respond();
    if (!h_commit_part || !pc_valid) return;
    pc_in_flight -= h_part_count;
    if (h_rsp.error) begin
      pc_valid = 1'b0;
      return;
    end
    pc_written += h_part_count;
    if (pc_written == pc_count) commit_due = 1'b1;
  endfunction

  // Run sequencing
  int cycle = 0;
  int restart_from[NumCtx] = '{0, 0};
  int restart_best = 1000;
  int run_index = 0;
  int idle_cycles = 0;
  bit finished = 1'b0;

  // Directed run settings
  function automatic void configure_change();
    change = change_e'(run_index % 3 + 1);
    run_cfg.mode = ModeSequential;
    run_cfg.depth = 3'd7;
    run_cfg.eos_enable = 1'b0;
    run_cfg.max_tokens = 80;
    eos_rate = 0;
    accept_percent = change == ChangeAfterReject ? 100 : 75;
    prompt_len = change == ChangeAfterReject ? 100 : $urandom_range(30, 9);
    ring_log2 = 8;
    run_cfg.hist_size_log2 = 5'(ring_log2);
    run_cfg.prompt_len = prompt_len;
    kv_seed_len = '0;
    run_faults = 1'b0;
    run_stop_planned = 1'b0;
    // The first verify rejects d1, leaving Lt at 101 with the draft at 107
    if (change == ChangeAfterReject) miss_position = prompt_len;
    change_done_phase = change == ChangeDepthMidRound ? 5 : 4;
  endfunction

  // Catch-up after the return to sequential mode
  function automatic void check_return(int ctx, step_t step);
    if (ctx != Draft) return;
    if (m_kind[Draft] == KindCatchUp) begin
      if (int'(step.position) != catch_up_next)
        fail($sformatf(
             "catch-up at %0d after the return, expected %0d", step.position, catch_up_next));
      for (int lane = 0; lane < int'(step.tokens); lane++) begin
        if (step.token_ids[lane] != stream_at(catch_up_next + lane))
          fail($sformatf(
               "catch-up lane %0d carries %0d, history entry %0d holds %0d",
               lane,
               step.token_ids[lane],
               catch_up_next + lane,
               stream_at(
                   catch_up_next + lane
               )
               ));
      end
      catch_up_next = int'(step.position) + int'(step.tokens);
    end else begin
      if (catch_up_next == clamp_length)
        fail($sformatf("draft step at %0d with no catch-up from %0d", step.position, clamp_length));
      if (int'(step.position) != catch_up_next || int'(step.position) != m_lt)
        fail($sformatf(
             "draft step at %0d, catch-up ended at %0d, Lt %0d", step.position, catch_up_next, m_lt
             ));
      change_phase++;
    end
  endfunction

  function automatic void change_launch(int ctx, step_t step);
    case (change)
      ChangeAfterReject: begin
        case (change_phase)
          0:
          if (ctx == Target && m_kind[Target] == KindDecode && int'(step.tokens) > 1) begin
            if (int'(step.position) != prompt_len || int'(step.tokens) != 8)
              fail($sformatf("first verify of %0d tokens at %0d", step.tokens, step.position));
            if (kv_len[Draft] != 32'(prompt_len + 7))
              fail($sformatf(
                   "draft valid length %0d before the first verify, expected %0d",
                   kv_len[Draft],
                   prompt_len + 7
                   ));
            request_cfg(ModeTargetOnly, 7);
            change_phase = 1;
          end
          2:
          if (ctx == Target && m_lt >= return_lt) begin
            request_cfg(ModeSequential, 7);
            catch_up_next = clamp_length;
            change_phase  = 3;
          end
          3: check_return(ctx, step);
          default: ;
        endcase
      end
      ChangeModeMidRound: begin
        case (change_phase)
          0:
          if (ctx == Draft && m_kind[Draft] == KindDraft && m_j == 2 && m_k == 7) begin
            request_cfg(ModeTargetOnly, 7);
            hold_draft_end = 1'b1;
            change_phase   = 1;
          end
          2:
          if (ctx == Target && m_lt >= return_lt) begin
            request_cfg(ModeSequential, 7);
            catch_up_next = clamp_length;
            change_phase  = 3;
          end
          3: check_return(ctx, step);
          default: ;
        endcase
      end
      ChangeDepthMidRound: begin
        case (change_phase)
          0:
          if (ctx == Draft && m_kind[Draft] == KindDraft && m_j == 3 && m_k == 7) begin
            request_cfg(ModeSequential, 2);
            change_phase = 1;
          end
          1, 3, 4:
          if (ctx == Target && m_kind[Target] == KindDecode && int'(step.tokens) > 1) begin
            automatic int expected = change_phase == 1 ? 8 : change_phase == 3 ? 3 : 7;
            if (int'(step.tokens) != expected)
              fail(
                  $sformatf(
                  "verify of %0d tokens after the depth change, expected %0d", step.tokens, expected
                  ));
            change_phase = change_phase == 1 ? 2 : change_phase + 1;
          end
          2:
          if (ctx == Draft && m_kind[Draft] == KindDraft && m_j == 1) begin
            if (m_k != 2) fail($sformatf("draft round of depth %0d after the change to 2", m_k));
            request_cfg(ModeSequential, 6);
            change_phase = 3;
          end
          default: ;
        endcase
      end
      default: ;
    endcase
  endfunction

  // Clamp at the commit after the change
  function automatic void change_commit();
    if (change_phase != 1 || change == ChangeDepthMidRound || change == ChangeNone) return;
    if (change == ChangeAfterReject) begin
      if (accepted != '0 || rejected != 4'd7)
        fail($sformatf(
             "first verify accepted %0d and rejected %0d, expected 0 and 7", accepted, rejected));
      if (committed != 32'(prompt_len + 1))
        fail($sformatf("Lt %0d after the rejection", committed));
    end else if (!m_draft_stale) begin
      fail("the draft step of the old round was not running at the commit");
    end
    if (kv_len[Draft] != committed)
      fail($sformatf(
           "draft valid length %0d after the commit, expected Lt = %0d", kv_len[Draft], committed));
    clamp_length = int'(committed);
    return_lt = clamp_length + (change == ChangeAfterReject ? 9 : 4);
    hold_draft_end = 1'b0;
    change_phase = 2;
  endfunction

  // Valid length held in target-only mode
  function automatic void change_cycle();
    if ((change == ChangeAfterReject || change == ChangeModeMidRound) && change_phase == 2 &&
        kv_len[Draft] != 32'(clamp_length)) begin
      fail($sformatf(
           "draft valid length %0d in target-only mode, clamped to %0d", kv_len[Draft], clamp_length
           ));
      clamp_length = int'(kv_len[Draft]);
    end
  endfunction

  function automatic void configure_run();
    run_cfg = '0;
    // Adaptive parallel mode has its own testbench, tb_fn_spec_parallel
    run_cfg.mode = $urandom_range(3, 0) == 0 ? ModeTargetOnly : ModeSequential;
    run_cfg.depth = 3'($urandom_range(7, 1));
    vocabulary = big ? BigVocabulary : $urandom_range(400, 8);
    salt = $urandom;
    accept_percent = $urandom_range(100, 0);
    eos_rate = $urandom_range(1, 0) ? $urandom_range(40, 4) : 0;
    run_cfg.eos_enable = $urandom_range(3, 0) != 0;
    run_cfg.eos_id = token_t'($urandom_range(vocabulary - 1, 0));
    run_cfg.max_tokens = $urandom_range(3, 0) == 0 ? 0 : $urandom_range(40, 1);
    prompt_len = $urandom_range(3, 0) == 0 ? $urandom_range(3, 1) : $urandom_range(30, 1);
    ring_log2 = $urandom_range(1, 0) ? 6 : $urandom_range(10, 6);
    run_stop_planned = $urandom_range(5, 0) == 0;
    run_stop_at = $urandom_range(3000, 20);

    // Runs that cross the end of a small ring, with long prompts and well-matched drafts
    if ($urandom_range(2, 0) == 0) begin
      ring_log2 = 6;
      prompt_len = $urandom_range(62, 40);
      run_cfg.max_tokens = $urandom_range(1, 0) ? 0 : $urandom_range(90, 30);
      accept_percent = $urandom_range(100, 70);
      run_cfg.mode = ModeSequential;
      eos_rate = 0;
      run_stop_planned = 1'b0;
    end
    run_cfg.hist_size_log2 = 5'(ring_log2);
    run_cfg.hist_base = {8'($urandom), 30'($urandom), 2'b00};
    run_cfg.prompt_len = prompt_len;
    kv_seed_len[Target] = $urandom_range(3, 0) == 0 ? $urandom_range(prompt_len + 3, 0) : 0;
    kv_seed_len[Draft] = $urandom_range(3, 0) == 0 ? $urandom_range(prompt_len + 3, 0) : 0;
    bank_valid = 2'b11;
    run_faults = fault_rate != 0 && $urandom_range(1, 0);
    if (big) begin
      run_cfg.mode = ModeSequential;
      run_cfg.depth = 3'd2;
      run_cfg.max_tokens = 8;
      eos_rate = 0;
      prompt_len = 3;
      run_cfg.prompt_len = 3;
      kv_seed_len = '0;
      run_faults = 1'b0;
      run_stop_planned = 1'b0;
      accept_percent = 60;
    end
    if (run_cfg.max_tokens == 0 && eos_rate == 0) begin
      run_stop_planned = 1'b1;
      run_stop_at = $urandom_range(30000, 5000);
    end
    change = ChangeNone;
    change_phase = 0;
    miss_position = -1;
    hold_draft_end = 1'b0;
    if (mode_change) configure_change();

    stream.delete();
    memory.delete();
    for (int index = 0; index <= ring_mask(); index++) memory[index] = $urandom;
    for (int index = 0; index < prompt_len; index++) begin
      token_t token;
      token = token_t'($urandom_range(vocabulary - 1, 0));
      stream.push_back(token);
      memory[index&ring_mask()] = 32'(token);
    end
  endfunction

  function automatic void model_start();
    m_active = 1'b1;
    m_stopping = 1'b0;
    m_stop_written = 1'b0;
    m_late_launches[0] = 0;
    m_late_launches[1] = 0;
    m_lt = kv_seed_len[Target] < prompt_len ? kv_seed_len[Target] : prompt_len - 1;
    m_gen = 0;
    m_prompt_done = 1'b0;
    m_v = kv_seed_len[Draft];
    m_j = 0;
    m_round = 1'b0;
    m_draft_stale = 1'b0;
    m_parked[0] = 1'b0;
    m_parked[1] = 1'b0;
    m_draft_faulted = 1'b0;
    m_draft_kv.delete();
    run_cycles = 0;
    parked_cycles = 0;
    stat_runs++;
  endfunction

  function automatic void check_run_end();
    int first_generated;
    if (!m_stopping) fail("run done without a stop condition");
    if (m_step_active[0] || m_step_active[1] || pc_valid) fail("run done with work in flight");
    if (committed != 32'(m_lt))
      fail($sformatf("COMMITTED %0d at the end, expected %0d", committed, m_lt));
    if (generated != 32'(m_gen))
      fail($sformatf("GENERATED %0d at the end, expected %0d", generated, m_gen));
    if (kv_len[Target] != 32'(m_lt)) fail("target KV length differs from COMMITTED");
    if (kv_len[Draft] != 32'(m_v))
      fail($sformatf("draft valid length %0d, expected %0d", kv_len[Draft], m_v));
    if (change != ChangeNone && change_phase != change_done_phase)
      fail($sformatf(
           "run with change %s ended in phase %0d of %0d",
           change.name(),
           change_phase,
           change_done_phase
           ));

    // Properties of the token stream, from the history itself
    if (m_gen != 0) begin
      first_generated = prompt_len;
      if (m_lt - first_generated + 1 != m_gen) fail("generated count does not match the history");
      if (run_cfg.max_tokens != 0 && m_gen > int'(run_cfg.max_tokens))
        fail("more tokens than MAX_TOKENS");
      for (int entry = first_generated; entry <= m_lt; entry++) begin
        token_t token;
        if (entry >= m_lt - ring_mask()) begin
          token = token_t'(memory[entry&ring_mask()]);
          if (token != stream_at(entry))
            fail($sformatf(
                 "history entry %0d holds %0d, the target-only stream has %0d",
                 entry,
                 token,
                 stream_at(
                     entry
                 )
                 ));
        end
        if (run_cfg.eos_enable && entry < m_lt && stream_at(entry) == run_cfg.eos_id)
          fail("a token was committed after EOS");
      end
      if (!m_stop_written && !(run_cfg.eos_enable && stream_at(
              m_lt
          ) == run_cfg.eos_id) &&
              !(run_cfg.max_tokens != 0 && m_gen == int'(run_cfg.max_tokens))) begin
        fail($sformatf(
             "run ended without STOP, EOS or MAX_TOKENS (%0d of %0d generated, last %0d, EOS %0d)",
             m_gen,
             run_cfg.max_tokens,
             stream_at(
                 m_lt
             ),
             run_cfg.eos_id
             ));
      end
    end
    m_active = 1'b0;
  endfunction

  initial begin
    if (!$value$plusargs("runs=%d", runs)) runs = 20;
    if (!$value$plusargs("big=%d", big)) big = 1'b0;
    if (!$value$plusargs("faults=%d", fault_rate)) fault_rate = 1500;
    if (!$value$plusargs("mode_change=%d", mode_change)) mode_change = 1'b0;
    if (!$value$plusargs("hist_errors=%d", hist_error_percent))
      hist_error_percent = mode_change ? 0 : 4;
    if (big) runs = 1;
    if (mode_change) runs = 3;
    stop_deadline = big ? 6_000_000 : 150000;
    run_cfg = '0;
    run_cfg.depth = 3'd1;
    run_cfg.prompt_len = 1;
    run_cfg.hist_size_log2 = 5'd6;
    run_start = 1'b0;
    run_stop = 1'b0;
    kv_seed_len = '0;
    bank_valid = '0;
    launch_ready = 1'b0;
    end_valid = 1'b0;
    end_ctx = '0;
    squash_done = '0;
    fault_abort = '0;
    retry_allowed = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    epoch = '0;
    argmax_valid = 1'b0;
    argmax = '0;
    hist_req_ready = 1'b0;
    hist_rsp_valid = 1'b0;
    hist_rsp = '0;
    vocabulary = 16;
    prompt_len = 1;
    ring_log2 = 6;
    m_active = 1'b0;
    m_abort[0] = 1'b0;
    m_abort[1] = 1'b0;
    m_parked[0] = 1'b0;
    m_parked[1] = 1'b0;
    m_step_active[0] = 1'b0;
    m_step_active[1] = 1'b0;
    m_expect_parked[0] = 0;
    m_expect_parked[1] = 0;
    pc_valid = 1'b0;
    expect_commit = 0;
    h_busy = 1'b0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      s_phase[ctx] = SchedIdle;
      s_stale_beats[ctx] = 0;
      abort_timer[ctx] = 0;
      epoch[ctx] = epoch_t'($urandom);
    end
    repeat (4) @(posedge clk);
    if (launch_valid || hist_req_valid || cmd_ready || cpl_valid || run_active)
      fail("a valid or ready output is high in reset");
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_fn_spec: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    if (rst_n && !finished) begin
      int beat_ctx;
      bit fault_now[NumCtx];
      bit beat_issued;
      bit end_issued;
      bit handoff_issued;
      argmax_upd_t beat;

      // Observe the cycle that just ended
      if (cpl_valid) begin
        int ctx;
        ctx = int'(cpl.ctx);
        if (s_phase[ctx] == SchedWaitCpl && cpl.epoch == epoch[ctx]) begin
          for (int lane = 0; lane < int'(s_step[ctx].tokens); lane++) begin
            if (lane_result(s_model[ctx][lane]) != int'(s_wanted[ctx][lane]))
              $fatal(
                  1,
                  "generator: lane %0d reference %0d, wanted %0d",
                  lane,
                  lane_result(
                      s_model[ctx][lane]
                  ),
                  s_wanted[ctx][lane]
              );
          end
          s_phase[ctx] = SchedEnd;
          s_delay[ctx] = $urandom_range(25, 0);
        end else if (cpl.epoch == epoch[ctx]) begin
          fail($sformatf("completion for ctx %0d without a HANDOFF", ctx));
        end
      end

      // Restart latency, from the edge that raises squash done to the edge that sees the relaunch
      if (launch_valid && restart_from[launch.ctx] != 0) begin
        if (cycle - restart_from[launch.ctx] < restart_best)
          restart_best = cycle - restart_from[launch.ctx];
        restart_from[launch.ctx] = 0;
      end

      if (launch_valid && launch_ready && !fault_abort[launch.ctx]) begin
        model_launch(int'(launch.ctx), launch.step);
        if (s_phase[launch.ctx] != SchedIdle)
          fail("launch while the scheduler still runs the context");
        sched_start(int'(launch.ctx), launch.step);
        change_launch(int'(launch.ctx), launch.step);
      end

      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
        if (s_phase[s_cmd_owner] == SchedHandoff) s_phase[s_cmd_owner] = SchedWaitCpl;
      end

      if (hist_req_valid && hist_req_ready) hist_accept(hist_req);

      if (token_commit) begin
        if (expect_commit == 0) begin
          fail("token commit that the model did not expect");
        end else begin
          if (committed != 32'(e_lt))
            fail($sformatf("COMMITTED %0d, expected %0d", committed, e_lt));
          if (generated != 32'(e_gen))
            fail($sformatf("GENERATED %0d, expected %0d", generated, e_gen));
          if (kv_len[Target] != 32'(e_lt)) fail("target KV length differs from COMMITTED");
          if (accepted != 4'(e_accepted) || rejected != 4'(e_rejected))
            fail($sformatf(
                 "accepted %0d rejected %0d, expected %0d and %0d",
                 accepted,
                 rejected,
                 e_accepted,
                 e_rejected
                 ));
          expect_commit = 0;
        end
        change_commit();
      end else if (expect_commit != 0) begin
        if (--expect_commit == 0) fail("the commit did not show within the window");
      end
      if (!token_commit && (accepted != '0 || rejected != '0))
        fail("accepted or rejected outside a commit");

      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (parked[ctx]) begin
          if (m_expect_parked[ctx] == 0) fail($sformatf("unexpected park of ctx %0d", ctx));
          m_expect_parked[ctx] = 0;
        end else if (m_expect_parked[ctx] != 0) begin
          if (--m_expect_parked[ctx] == 0) fail($sformatf("ctx %0d was not parked", ctx));
        end
      end
      if (squash_req != '0 || squash_event) fail("squash request outside adaptive parallel mode");
      change_cycle();

      if (run_active != (m_active && !run_done) && !(m_active && run_cycles == 0))
        fail($sformatf("run active %0d, model %0d", run_active, m_active));
      if (run_done) begin
        if (!m_active) fail("run done outside a run");
        else check_run_end();
      end

      // Pulses end
      run_start <= 1'b0;
      run_stop <= 1'b0;
      end_valid <= 1'b0;
      fault_abort <= '0;
      squash_done <= '0;
      hist_rsp_valid <= 1'b0;
      argmax_valid <= 1'b0;

      // Faults, before the scheduler acts, so an aborted step never retires
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        fault_now[ctx] = 1'b0;
        if (abort_timer[ctx] != 0) begin
          if (--abort_timer[ctx] == 0) begin
            squash_done[ctx]   <= 1'b1;
            retry_allowed[ctx] <= abort_retry[ctx];
            m_abort[ctx] = 1'b0;
            restart_from[ctx] = abort_retry[ctx] && !m_stopping ? cycle : 0;
            if (!abort_retry[ctx]) begin
              m_parked[ctx] = 1'b1;
              m_expect_parked[ctx] = 4;
              stat_parks++;
            end
          end
        end else if (m_active && run_faults && !m_parked[ctx] && !m_abort[ctx] && $urandom_range(
                fault_rate, 0
            ) == 0 && (s_phase[ctx] != SchedIdle || $urandom_range(
                7, 0
            ) == 0)) begin
          fault_now[ctx] = 1'b1;
          fault_abort[ctx] <= 1'b1;
          epoch[ctx] <= epoch[ctx] + epoch_t'(1);
          if (cmd_valid && !cmd_ready && s_cmd_owner == ctx) begin
            cmd_valid <= 1'b0;
            cmd_dropped = 1'b1;
          end
          sched_kill(ctx);
          model_abort(ctx);
          abort_timer[ctx] = $urandom_range(50, 4);
          abort_retry[ctx] = $urandom_range(9, 0) != 0;
          stat_faults++;
        end
      end

      // Scheduler, one END a cycle
      end_issued = 1'b0;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        case (s_phase[ctx])
          SchedDelay: if (s_delay[ctx]-- == 0) s_phase[ctx] = SchedBeats;
          SchedEnd: begin
            if (s_delay[ctx] > 0) begin
              s_delay[ctx]--;
            end else if (!end_issued && !(ctx == Draft && hold_draft_end)) begin
              end_valid <= 1'b1;
              end_ctx   <= ctx_t'(ctx);
              s_phase[ctx] = SchedIdle;
              model_retire(ctx);
              end_issued = 1'b1;
            end
          end
          default: ;
        endcase
      end

      // The controller applies a commit in the cycle after the history answer reaches it, after
      // an END of that cycle, so the model does the same here
      if (commit_due) begin
        commit_due = 1'b0;
        model_commit();
      end

      // Beats of both contexts, with gaps, and a few of old epochs after an abort
      beat_ctx = $urandom_range(1, 0);
      beat_issued = 1'b0;
      for (int attempt = 0; attempt < NumCtx; attempt++) begin
        int ctx;
        ctx = (beat_ctx + attempt) % NumCtx;
        if (!beat_issued && $urandom_range(7, 0) != 0) begin
          if (s_stale_beats[ctx] > 0 && !fault_now[ctx]) begin
            argmax_valid <= 1'b1;
            argmax <= '0;
            argmax.ctx <= ctx_t'(ctx);
            argmax.epoch <= s_stale_epoch[ctx];
            argmax.channel <= size_t'($urandom_range(vocabulary - 1, 0));
            argmax.logits <= {TokenLanes{PositiveInf}};
            s_stale_beats[ctx]--;
            beat_issued = 1'b1;
          end else if (s_phase[ctx] == SchedBeats && !fault_now[ctx]) begin
            argmax_valid <= 1'b1;
            beat = sched_beat(ctx);
            argmax <= beat;
            beat_issued = 1'b1;
            if (s_tile_index[ctx] == s_tiles[ctx].size()) begin
              s_phase[ctx] = SchedHandoff;
              s_delay[ctx] = $urandom_range(3, 0);
            end
          end
        end
      end

      // HANDOFF commands
      handoff_issued = cmd_valid && !cmd_ready && !cmd_dropped;
      cmd_dropped = 1'b0;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (s_phase[ctx] == SchedHandoff && !fault_now[ctx]
            && !(cmd_valid && !cmd_ready && s_cmd_owner == ctx)) begin
          if (s_delay[ctx] > 0) begin
            s_delay[ctx]--;
          end else if (!handoff_issued) begin
            cmd_valid <= 1'b1;
            cmd <= '0;
            cmd.ctx <= ctx_t'(ctx);
            cmd.epoch <= epoch[ctx];
            cmd.opcode <= OpHandoff;
            s_cmd_owner = ctx;
            handoff_issued = 1'b1;
          end
        end
      end

      // History responses
      if (h_busy) begin
        if (--h_timer == 0) begin
          hist_rsp_valid <= 1'b1;
          hist_rsp <= h_rsp;
          h_busy = 1'b0;
          hist_respond();
        end
      end

      // Handshake readiness
      launch_ready   <= $urandom_range(9, 0) < 7;
      hist_req_ready <= $urandom_range(9, 0) < 6;

      // Run sequencing
      if (m_active) begin
        run_cycles++;
        if (m_parked[Target] && !m_stopping) parked_cycles++;
        if (run_stop_planned && run_cycles == run_stop_at || run_cycles == stop_deadline
            || parked_cycles == 200) begin
          if (!m_stopping) stat_user_stops++;
          run_stop <= 1'b1;
          m_stopping = 1'b1;
          m_stop_written = 1'b1;
          m_late_launches[0] = 1;
          m_late_launches[1] = 1;
        end
        if (run_cycles == stop_deadline + 200000) begin
          fail("run did not end after STOP");
          finished = 1'b1;
        end
        // START while a run is active changes nothing
        if (run_cycles == 50 && !m_stopping) begin
          run_start <= 1'b1;
          stat_ignored_starts++;
        end
      end else if (abort_timer[0] == 0 && abort_timer[1] == 0 && !h_busy) begin
        idle_cycles++;
        if (idle_cycles == 10 && run_index < runs && !big && $urandom_range(3, 0) == 0) begin
          // START without a valid target program is ignored
          bank_valid <= 2'b10;
          run_start  <= 1'b1;
          stat_ignored_starts++;
          idle_cycles = -20;
        end else if (idle_cycles == 30) begin
          if (run_index == runs) begin
            finished = 1'b1;
            $display(
                "tb_fn_spec: %0d runs, %0d launches, %0d verifies, %0d drafts accepted, %0d commits",
                stat_runs, stat_launches, stat_verifies, stat_accepted, stat_commits);
            $display(
                "tb_fn_spec: %0d faults, %0d parks, %0d history errors, %0d split at the ring end, %0d catch-up steps",
                stat_faults, stat_parks, stat_hist_errors, stat_wraps, stat_catch_up);
            $display("tb_fn_spec: stops by EOS %0d, by limit %0d, by STOP %0d, %0d ignored starts",
                     stat_eos_stops, stat_limit_stops, stat_user_stops, stat_ignored_starts);
            // A pulse driven at one edge is seen by the controller in the next cycle, and its
            // launch is seen here one edge after it rises, so one edge is taken off
            $display("tb_fn_spec: fastest relaunch offered %0d cycles after squash done",
                     restart_best - 1);
            if (!big && !mode_change && restart_best - 1 > 2)
              fail("no relaunch within 2 cycles of squash done");
            if (stat_commits == 0 || (!big && !mode_change && (stat_verifies == 0 || stat_wraps == 0 || stat_faults == 0)))
              fail("coverage: no commits, verifies, ring splits or faults");
            if (errors == 0) $display("PASS tb_fn_spec");
            else $display("FAIL tb_fn_spec: %0d mismatches", errors);
            $finish;
          end else begin
            configure_run();
            run_start <= 1'b1;
            model_start();
            run_index++;
            idle_cycles = 0;
          end
        end
      end
    end
  end

endmodule
