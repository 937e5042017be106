// Speculation controller against models of the scheduler, the tensor drain and the history client
module tb_fn_spec;

  import fn_pkg::*;
  import fn_regs_pkg::*;
  import spec_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 12_000_000;
  localparam int unsigned BigVocabulary = 131072;
  localparam int unsigned CommitWindow = 8;
  `include "spec_tb_harness.svh"

  // Test settings
  int stop_deadline;
  bit commit_due = 1'b0;
  bit cmd_dropped = 1'b0;
  bit big;
  int hist_error_percent;
  bit mode_change;
  bit zero_commit;
  bit planned_read_faults;
  bit planned_read_parks;

  // Token-history reads that fail: 1 every read, 2 the first two issues of every read. A read that
  // fails for the third time in a row must fault its context (cause 10 or 11, the failed burst's
  // address), and no read of that context may be issued before the abort.
  int hist_fail;
  bit run_decerr;
  int h_fail_count;
  bit h_expect_fault;
  int h_expect_deadline;
  fault_t h_expect;
  ext_addr_t h_error_addr;
  int run_read_faults;
  int stat_hist_read_faults = 0;
  int stat_recovered_reads = 0;

  // Per-run settings
  int eos_rate;
  bit run_faults;
  bit run_stop_planned;
  int run_stop_at;
  int parked_cycles;
  bit zero_commit_armed;
  int run_planned_faults;

  // MAX_TOKENS lowered to GENERATED under a running target step, and aborts of a context whose
  // history read is planned but not yet taken
  int stat_zero_limits = 0;
  int stat_zero_commits = 0;
  int stat_planned_read_faults = 0;
  int stat_offered_read_faults = 0;

  // One abort a run with no retry of a context whose planned history read waits behind another
  // access, and the parks that landed while that access still held the port
  int run_park_ctx;
  int run_park_aim;
  int run_waiting_parks;
  int plan_age[NumCtx] = '{0, 0};
  int h_held = 0;
  int park_serial[NumCtx] = '{-1, -1};
  int stat_waiting_parks = 0;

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

  function automatic void request_cfg(spec_mode_e mode, int depth);
    cfg_pending = 1'b1;
    cfg_mode = mode;
    cfg_depth = 3'(depth);
  endfunction

  // Token oracle: the target's next token depends on the position and the input token only, so
  // the token stream is fixed by the prompt whatever the mode, the depth or the faults.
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

  // Controller model, written from the specification
  typedef enum {
    KindPrompt,
    KindDecode,
    KindCatchUp,
    KindDraft
  } kind_e;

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

  // The model takes a draft abort in the cycle before the controller sees it. A target launch
  // accepted in the abort's cycle was offered before it, so it is judged against the round as it
  // stood before the abort.
  bit a_round;
  int a_j;
  int a_k;

  // Owners of the history reads, -1 for a write or no known context and -2 for either of them. A
  // context's read counts as taken from its acceptance to its launch, its abort or an error
  // answer, so while it is taken a read of the same entry is the other context's. A read cut at
  // the ring end is followed by its second part from entry 0.
  bit r_taken[NumCtx] = '{0, 0};
  int h_serial = 0;
  int h_read_owner = -1;
  bit h_read_cut = 1'b0;
  bit h_second_due = 1'b0;
  int stat_unowned_reads = 0;

  // Reads after an abort. The controller has one history access in flight at a time, from its
  // issue to its answer, and the port takes them in that order. A context aborted while the port
  // was free may have issued its read in the abort's cycle at the latest, and that read is then
  // the next access the port takes. A context aborted while the port held an access has issued
  // nothing that the port has not taken, so every later read of it breaks the abort or the park.
  int a_entry[NumCtx] = '{-1, -1};
  int a_cycle[NumCtx] = '{0, 0};
  int p_cycle[NumCtx] = '{0, 0};
  bit a_read_allowed[NumCtx] = '{0, 0};
  int stat_reads_after_abort = 0;

  // Matches of a read against both contexts
  bit r_match[NumCtx];
  bit r_left[NumCtx];
  int r_most[NumCtx];

  // A read of an entry that both contexts were due to read, made by either. A second read of
  // that entry while one of them is aborted is given to the healthy one, until its launch shows
  // which read was its own.
  bit pend_active = 1'b0;
  int pend_index;
  int pend_second;
  int pend_second_at;
  int pend_healthy;
  int pend_blocked;
  bit pend_parked;

  // Draft KV cache: the input token each position was last written with, or -1 when an aborted
  // step may have left it half written
  int m_draft_kv[int];

  // Pending commit
  int expect_commit;

  // Statistics
  int stat_runs, stat_launches, stat_verifies, stat_accepted, stat_commits, stat_faults;
  int stat_verifies_at_draft_abort = 0;
  int stat_parks, stat_hist_errors, stat_wraps, stat_eos_stops, stat_limit_stops, stat_user_stops;
  int stat_catch_up, stat_ignored_starts, stat_read_faults;

  // Draft seeds above PROMPT_LEN - 1: the valid length after START and the draft's first step
  bit seed_clamp;
  bit seed_checked;
  bit draft_launched;
  int stat_seed_steps = 0;

  // Draft valid length at the last edge, and the last cycle of another event that moves it
  logic [31:0] draft_length_seen = '0;
  int length_event_at = 0;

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
        if (position >= seed_length(Draft)) begin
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
          bit round;
          int drafted;
          int depth;
          stat_verifies++;
          round   = fault_abort[Draft] ? a_round : m_round;
          drafted = fault_abort[Draft] ? a_j : m_j;
          depth   = fault_abort[Draft] ? a_k : m_k;
          if (fault_abort[Draft]) stat_verifies_at_draft_abort++;
          if (!sequential_now()) fail("verify step outside sequential mode");
          if (!round || drafted != depth || int'(step.tokens) != depth + 1)
            fail($sformatf(
                 "verify of %0d tokens with %0d of %0d drafts", step.tokens, drafted, depth));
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
      if (seed_clamp && !draft_launched) begin
        if (int'(step.position) != prompt_len - 1 || step.tokens != 4'd1)
          fail($sformatf(
               "first draft step: %0d tokens at %0d, expected the last prompt token at %0d",
               step.tokens,
               step.position,
               prompt_len - 1
               ));
        else stat_seed_steps++;
      end
      draft_launched = 1'b1;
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
    resolve_launch(ctx);
    r_taken[ctx] = 1'b0;
  endfunction

  // The argmax a draft step must produce in one lane
  function automatic token_t draft_result(step_t step, int lane);
    return draft_next(step.position + lane, step.token_ids[lane]);
  endfunction

  function automatic void model_retire(int ctx);
    step_t step;
    int offered;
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

    if (size_commit(step, m_kind[ctx] == KindPrompt, m_gen, offered) == 0) begin
      m_stopping = 1'b1;
      stat_limit_stops++;
      if (offered != 0) stat_zero_commits++;
    end
  endfunction

  function automatic void model_commit();
    length_event_at = cycle;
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
    int most;
    if (r_taken[ctx] || !next_read(ctx, a_entry[ctx], most)) a_entry[ctx] = -1;
    a_cycle[ctx] = cycle;
    a_read_allowed[ctx] = !h_busy;
    r_taken[ctx] = 1'b0;
    if (pend_active && pend_second >= 0 && ctx == pend_healthy) pend_active = 1'b0;
    if (ctx == Draft && m_step_active[ctx]) begin
      for (int lane = 0; lane < int'(m_step[ctx].tokens); lane++) begin
        m_draft_kv[int'(m_step[ctx].position)+lane] = -1;
      end
    end
    m_abort[ctx] = 1'b1;
    m_step_active[ctx] = 1'b0;
    if (ctx == Draft) begin
      a_round = m_round;
      a_j = m_j;
      a_k = m_k;
      m_j = 0;
      m_round = 1'b0;
      if (m_v > limit_now()) m_v = limit_now();
      m_draft_faulted = 1'b1;
    end
  endfunction

  // Aborts in the scheduler model
  int abort_timer[NumCtx];
  bit abort_retry[NumCtx];

  function automatic void sched_kill(int ctx);
    if (s_phase[ctx] == SchedBeats || s_phase[ctx] == SchedDelay) begin
      s_stale_beats[ctx] = $urandom_range(4, 0);
      s_stale_epoch[ctx] = epoch[ctx];
    end
    s_phase[ctx] = SchedIdle;
  endfunction

  // Faults at random, mostly while the scheduler runs the context
  function automatic bit random_fault_due(int ctx);
    if ($urandom_range(fault_rate, 0) != 0) return 1'b0;
    return s_phase[ctx] != SchedIdle || $urandom_range(7, 0) == 0;
  endfunction

  // Next history read of an idle context by the run state alone, whatever its abort or park: the
  // entry it starts from and the most entries it takes
  function automatic bit next_read(int ctx, output int entry, output int most);
    entry = -1;
    most  = 0;
    if (!m_active || m_step_active[ctx]) return 1'b0;
    if (ctx == Target) begin
      if (m_prompt_done || pc_valid) return 1'b0;
      entry = m_lt;
      most  = prompt_len - m_lt < 8 ? prompt_len - m_lt : 8;
      return 1'b1;
    end
    if (!sequential_now() || !bank_valid[Draft] || m_v >= limit_now()) return 1'b0;
    entry = m_v;
    most  = limit_now() - m_v < 8 ? limit_now() - m_v : 8;
    return 1'b1;
  endfunction

  // Next plan of an idle context that reads the history, and the entry it reads from
  function automatic bit planned_read(int ctx, output int entry);
    int most;
    entry = -1;
    if (m_stopping || m_abort[ctx] || m_parked[ctx]) return 1'b0;
    return next_read(ctx, entry, most);
  endfunction

  // Whether the answer to the other context's read waits for the run's park, while the context
  // to be parked may still plan a read
  function automatic bit park_hold();
    int ctx;
    ctx = run_park_ctx;
    if (!planned_read_parks || ctx < 0 || h_held >= 1000 || h_read_owner != NumCtx - 1 - ctx)
      return 1'b0;
    if (!m_active || m_stopping || m_abort[ctx] || m_parked[ctx]) return 1'b0;
    return ctx == Target ? !m_prompt_done : m_step_active[Draft] || m_v < limit_now();
  endfunction

  // The context whose planned read the history request is, or -1
  function automatic int read_owner_of(hist_req_t request);
    int entry;
    if (request.write || request.addr < run_cfg.hist_base) return -1;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (planned_read(
              ctx, entry
          ) && int'((request.addr - run_cfg.hist_base) >> 2) == (entry & ring_mask()))
        return ctx;
    end
    return -1;
  endfunction

  // The context whose planned read is shown on the history port and not taken, or -1
  function automatic int offered_read_ctx();
    if (!hist_req_valid || hist_req_ready || h_busy) return -1;
    return read_owner_of(hist_req);
  endfunction

  // Further aborts of this kind: in the cycle the read's answer arrives, and a few cycles after
  // START, while the first plans of the run form
  int read_owner = -1;
  int start_fault_at = -1;
  int start_fault_ctx = 0;
  int stat_response_faults = 0;
  int stat_start_faults = 0;

  // History client model
  int h_last_end;
  int read_fault_ctx = -1;

  function automatic bit blocked(int ctx);
    return m_abort[ctx] || m_parked[ctx];
  endfunction

  // Contexts that may have made a read from ring entry index: a healthy one by the read it would
  // plan now, an aborted or parked one also by the read it had planned at its abort
  function automatic void find_matches(int index);
    int entry;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      r_match[ctx] = next_read(ctx, entry, r_most[ctx]) && (entry & ring_mask()) == index;
      if (!r_match[ctx]) r_most[ctx] = 8;
      r_left[ctx]  = blocked(ctx) && a_entry[ctx] >= 0 && (a_entry[ctx] & ring_mask()) == index;
      r_match[ctx] = r_match[ctx] || r_left[ctx];
    end
  endfunction

  // A launch of a context that either made the first read of the pair or was given the second.
  // If it was given the second and that read is still out, its own read was the first, so the
  // second was made by the aborted or parked context.
  function automatic void resolve_launch(int ctx);
    if (!pend_active) return;
    if (pend_second < 0) begin
      pend_active = 1'b0;
      return;
    end
    if (ctx != pend_healthy) return;
    pend_active = 1'b0;
    if (!h_busy || h_serial != pend_second) return;
    if (pend_parked) begin
      fail($sformatf(
           "history read at entry %0d by ctx %0d at cycle %0d, parked at cycle %0d after its abort at cycle %0d",
           pend_index,
           pend_blocked,
           pend_second_at,
           p_cycle[pend_blocked],
           a_cycle[pend_blocked]
           ));
    end else begin
      fail($sformatf(
           "history read at entry %0d by ctx %0d at cycle %0d, after a read of that entry since its abort at cycle %0d",
           pend_index,
           pend_blocked,
           pend_second_at,
           a_cycle[pend_blocked]
           ));
    end
  endfunction

  function automatic void take_read(int ctx);
    if (!a_read_allowed[ctx]) r_taken[ctx] = 1'b1;
  endfunction

  // Owner of a read that both contexts match, -2 for either of them or -1 for neither. A
  // healthy context with no read taken is free.
  function automatic int owner_of_two(int index);
    bit free[NumCtx];
    for (int ctx = 0; ctx < NumCtx; ctx++) free[ctx] = !blocked(ctx) && !r_taken[ctx];

    // Second read of the pair's entry
    if (pend_active && pend_second < 0 && index == pend_index) begin
      if (free[Target] && free[Draft]) begin
        pend_active = 1'b0;
        take_read(Target);
        take_read(Draft);
        return -2;
      end
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        int other;
        other = NumCtx - 1 - ctx;
        if (free[ctx] && blocked(other) && !a_read_allowed[other]) begin
          pend_second = h_serial;
          pend_second_at = cycle;
          pend_healthy = ctx;
          pend_blocked = other;
          pend_parked = m_parked[other];
          return ctx;
        end
      end
      pend_active = 1'b0;
    end

    // First read of an entry that a free context and the other, free or just aborted, may
    // both have made
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      int other;
      other = NumCtx - 1 - ctx;
      if (free[ctx] && (free[other] || blocked(other) && a_read_allowed[other])) begin
        pend_active = 1'b1;
        pend_index  = index;
        pend_second = -1;
        return -2;
      end
    end

    for (int ctx = 0; ctx < NumCtx; ctx++) if (free[ctx]) return ctx;
    for (int ctx = 0; ctx < NumCtx; ctx++) if (blocked(ctx) && a_read_allowed[ctx]) return ctx;
    for (int ctx = 0; ctx < NumCtx; ctx++) if (r_left[ctx]) return ctx;
    for (int ctx = 0; ctx < NumCtx; ctx++) if (blocked(ctx)) return ctx;
    return -1;
  endfunction

  // The other reading of a read that a healthy context with a read of that entry taken also
  // matches
  function automatic string other_reader(int owner);
    int other;
    other = NumCtx - 1 - owner;
    if (!r_match[other] || blocked(other)) return "";
    return $sformatf(", or a second read of ctx %0d before its launch", other);
  endfunction

  function automatic void check_read_owner(hist_req_t request, int index, int count);
    int owner;
    string alternative;
    h_serial++;
    if (request.write) begin
      h_read_owner = -1;
      h_read_cut = 1'b0;
      h_second_due = 1'b0;
      a_read_allowed = '{0, 0};
      return;
    end
    if (h_second_due && index == 0) begin
      h_second_due = 1'b0;
      h_read_cut = 1'b0;
      a_read_allowed = '{0, 0};
      return;
    end
    h_second_due = 1'b0;

    find_matches(index);
    if (r_match[Target] != r_match[Draft]) owner = r_match[Target] ? Target : Draft;
    else if (r_match[Target]) owner = owner_of_two(index);
    else owner = -1;

    if (owner == -1) begin
      stat_unowned_reads++;
    end else if (owner >= 0 && blocked(owner)) begin
      alternative = other_reader(owner);
      if (a_read_allowed[owner]) begin
        stat_reads_after_abort++;
      end else if (r_match[Target] && r_match[Draft] && blocked(NumCtx - 1 - owner)) begin
        fail($sformatf(
             "history read at entry %0d at cycle %0d, with ctx 0 %s since cycle %0d and ctx 1 %s since cycle %0d",
             index,
             cycle,
             m_parked[Target] ? "parked" : "aborted",
             m_parked[Target] ? p_cycle[Target] : a_cycle[Target],
             m_parked[Draft] ? "parked" : "aborted",
             m_parked[Draft] ? p_cycle[Draft] : a_cycle[Draft]
             ));
      end else if (m_parked[owner]) begin
        fail($sformatf(
             "history read at entry %0d by ctx %0d at cycle %0d, parked at cycle %0d after its abort at cycle %0d%s",
             index,
             owner,
             cycle,
             p_cycle[owner],
             a_cycle[owner],
             alternative
             ));
      end else begin
        fail($sformatf(
             "history read at entry %0d by ctx %0d at cycle %0d, aborted at cycle %0d while the port was busy%s",
             index,
             owner,
             cycle,
             a_cycle[owner],
             alternative
             ));
      end
    end else if (owner >= 0) begin
      take_read(owner);
    end
    h_read_owner = owner;
    h_read_cut = index + count == ring_mask() + 1 && count < (owner >= 0 ? r_most[owner] : 8);
    a_read_allowed = '{0, 0};
  endfunction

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
    check_read_owner(request, index, count);
    if (index == 0 && h_last_end == ring_mask() + 1) stat_wraps++;
    h_last_end = index + count;
    h_busy = 1'b1;
    h_timer = $urandom_range(20, 1);
    h_held = 0;

    // One read in eight gets a fault on one context while it is out, which hits the context
    // whose step waits for it half the time
    read_fault_ctx = !request.write && $urandom_range(7, 0) == 0 ? $urandom_range(1, 0) : -1;
    h_rsp = '0;
    h_rsp.write = request.write;
    h_rsp.error = $urandom_range(99, 0) < hist_error_percent;
    if (hist_fail != 0) begin
      h_rsp.error = !request.write && (hist_fail == 1 || h_fail_count < 2);
      if (!request.write && h_fail_count == 3) fail("history read issued after its third error");
      if (h_rsp.error) begin
        h_rsp.decerr = run_decerr;
        h_rsp.error_addr = {request.addr[ExtAddrW-1:5], 5'd0};
      end
    end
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
        take_commit_write(request, first, count);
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
    if (!h_rsp.write) begin
      if (h_rsp.error) begin
        if (h_read_owner >= 0) r_taken[h_read_owner] = 1'b0;
        if (h_read_owner == -2) r_taken = '{0, 0};
        pend_active = 1'b0;
      end
      h_second_due = h_read_cut && !h_rsp.error;
    end
    if (!h_commit_part || !pc_valid) return;
    pc_in_flight -= h_part_count;
    if (h_rsp.error) begin
      pc_valid = 1'b0;
      return;
    end
    pc_written += h_part_count;
    if (pc_written == pc_count) commit_due = 1'b1;
  endfunction

  // Relaunch latency
  int restart_from[NumCtx] = '{0, 0};
  int restart_best = 1000;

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

  // Target-only runs without wraps, so each read is one request. Every run with failing reads
  // faults the target twice and parks it, and STOP ends the run.
  function automatic void configure_hist_fail();
    run_cfg.mode = ModeTargetOnly;
    run_cfg.eos_enable = 1'b0;
    eos_rate = 0;
    prompt_len = $urandom_range(24, 2);
    run_cfg.prompt_len = prompt_len;
    run_cfg.max_tokens = hist_fail == 1 ? 3 : $urandom_range(6, 1);
    ring_log2 = 10;
    run_cfg.hist_size_log2 = 5'(ring_log2);
    kv_seed_len = '0;
    run_faults = 1'b0;
    run_stop_planned = 1'b0;
    run_decerr = $urandom_range(1, 0);
    h_fail_count = 0;
    h_expect_fault = 1'b0;
    run_read_faults = 0;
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
    zero_commit_armed = 1'b0;
    run_planned_faults = 0;
    start_fault_at = planned_read_faults ? int'(cycle) + $urandom_range(8, 2) : -1;
    start_fault_ctx = $urandom_range(1, 0);
    if (zero_commit) begin
      zero_commit_armed = 1'b1;
      run_cfg.max_tokens = $urandom_range(1, 0) ? 0 : $urandom_range(90, 30);
      run_cfg.eos_enable = 1'b0;
      eos_rate = 0;
      run_stop_planned = 1'b0;
      run_stop_at = 30000;
      if (run_cfg.max_tokens == 0) run_stop_planned = 1'b1;
    end
    if (planned_read_faults || planned_read_parks) begin
      // Long prompts and catch-ups keep reads planned often
      prompt_len = $urandom_range(60, 20);
      run_cfg.prompt_len = prompt_len;
      run_cfg.mode = ModeSequential;
    end

    // Three runs in four park the draft behind the target's read or a commit write, and the
    // fourth parks the target behind the draft's read. The draft starts off the target's steps
    // of eight, so their reads never start at one entry and each read has one owner.
    run_park_ctx = -1;
    if (planned_read_parks) begin
      run_park_ctx = run_index % 4 == 3 ? Target : Draft;
      run_park_aim = run_park_ctx;
      run_faults = 1'b0;
      run_stop_planned = 1'b0;
      kv_seed_len[Target] = 8 * $urandom_range(1, 0);
      kv_seed_len[Draft] = kv_seed_len[Target] + $urandom_range(7, 1);
    end
    change = ChangeNone;
    change_phase = 0;
    miss_position = -1;
    hold_draft_end = 1'b0;
    if (mode_change) configure_change();
    if (hist_fail != 0) configure_hist_fail();
    if (seed_clamp) begin
      // The first run is the case of a short prompt below a long draft seed
      run_cfg.mode = ModeSequential;
      run_cfg.depth = 3'd2;
      run_cfg.max_tokens = stat_runs == 0 ? 4 : $urandom_range(12, 1);
      run_cfg.eos_enable = 1'b0;
      prompt_len = stat_runs == 0 ? 3 : $urandom_range(20, 1);
      run_cfg.prompt_len = prompt_len;
      kv_seed_len[Target] = stat_runs == 0 ? 0 : $urandom_range(prompt_len + 3, 0);
      kv_seed_len[Draft] = stat_runs == 0 ? 10 : prompt_len + $urandom_range(12, 0);
      run_stop_planned = 1'b0;
      eos_rate = 0;
    end
    seed_history();
  endfunction

  function automatic void model_start();
    m_active = 1'b1;
    m_stopping = 1'b0;
    m_stop_written = 1'b0;
    m_late_launches[0] = 0;
    m_late_launches[1] = 0;
    m_lt = seed_length(Target);
    m_gen = 0;
    m_prompt_done = 1'b0;
    m_v = seed_length(Draft);
    seed_checked = 1'b0;
    draft_launched = 1'b0;
    m_j = 0;
    m_round = 1'b0;
    m_draft_stale = 1'b0;
    m_parked[0] = 1'b0;
    m_parked[1] = 1'b0;
    r_taken = '{0, 0};
    pend_active = 1'b0;
    run_waiting_parks = 0;
    m_draft_faulted = 1'b0;
    m_draft_kv.delete();
    run_cycles = 0;
    parked_cycles = 0;
    stat_runs++;
  endfunction

  function automatic void check_run_end();
    int first_generated;
    if (!m_stopping) fail("run done without a stop condition");
    if (planned_read_parks && run_waiting_parks == 0)
      fail($sformatf(
           "coverage: no park of ctx %0d while its planned history read waited", run_park_aim));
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
    if (!$value$plusargs("zero_commit=%d", zero_commit)) zero_commit = 1'b0;
    if (!$value$plusargs("planned_read_faults=%d", planned_read_faults)) planned_read_faults = 1'b0;
    if (!$value$plusargs("planned_read_parks=%d", planned_read_parks)) planned_read_parks = 1'b0;
    if (!$value$plusargs("hist_fail=%d", hist_fail)) hist_fail = 0;
    if (hist_fail != 0) fault_rate = 0;
    if (!$value$plusargs("seed_clamp=%d", seed_clamp)) seed_clamp = 1'b0;
    if (!$value$plusargs("hist_errors=%d", hist_error_percent))
      hist_error_percent = mode_change ? 0 : 4;
    if (big) runs = 1;
    if (mode_change) runs = 3;
    stop_deadline = big ? 6_000_000 : 150000;
    drive_idle(6);
    m_active = 1'b0;
    m_abort[0] = 1'b0;
    m_abort[1] = 1'b0;
    m_parked[0] = 1'b0;
    m_parked[1] = 1'b0;
    m_step_active[0] = 1'b0;
    m_step_active[1] = 1'b0;
    expect_commit = 0;
    abort_timer = '{0, 0};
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
      bit fault_now[NumCtx];
      int retired;
      int planned_fault;
      bit park_fault;

      // Observe the cycle that just ended
      if (cpl_valid) check_completion('{25, 25});

      // The draft's valid length is a register, so the END that moves it shows a cycle later.
      // Commits, aborts, starts and launches move it too and are left a few cycles.
      if (end_valid && end_ctx == ctx_t'(Draft) && kv_len[Draft] != draft_length_seen &&
          cycle - length_event_at > 3) begin
        fail($sformatf(
             "draft valid length moved from %0d to %0d in the cycle of its END",
             draft_length_seen,
             kv_len[Draft]
             ));
      end
      draft_length_seen = kv_len[Draft];

      // The valid length moves with the run's start, so it shows at the edge that first sees the
      // run active
      if (m_active && run_active && !seed_checked) begin
        seed_checked = 1'b1;
        if (kv_len[Draft] != 32'(m_v))
          fail($sformatf(
               "draft valid length %0d after START with KV_SEED_LEN %0d and PROMPT_LEN %0d, expected %0d",
               kv_len[Draft],
               kv_seed_len[Draft],
               prompt_len,
               m_v
               ));
      end

      // Restart latency, from the edge that raises squash done to the edge that sees the relaunch
      if (launch_valid && restart_from[launch.ctx] != 0) begin
        if (cycle - restart_from[launch.ctx] < restart_best)
          restart_best = cycle - restart_from[launch.ctx];
        restart_from[launch.ctx] = 0;
      end

      if (launch_valid && launch_ready && !fault_abort[launch.ctx]) begin
        // MAX_TOKENS reaches the commit path a cycle after the write, long before this step's END
        if (zero_commit_armed && launch.ctx == ctx_t'(Target) && m_prompt_done && !m_stopping &&
            m_gen != 0 && !pc_valid && $urandom_range(
                2, 0
            ) == 0) begin
          run_cfg.max_tokens = 32'(m_gen);
          zero_commit_armed  = 1'b0;
          stat_zero_limits++;
        end
        model_launch(int'(launch.ctx), launch.step);
        length_event_at = cycle;
        if (s_phase[launch.ctx] != SchedIdle)
          fail("launch while the scheduler still runs the context");
        sched_start(int'(launch.ctx), launch.step, 12);
        change_launch(int'(launch.ctx), launch.step);
      end

      if (planned_read_faults && hist_req_valid && hist_req_ready && !hist_req.write)
        read_owner = read_owner_of(hist_req);
      take_handshakes();

      if (token_commit) begin
        if (expect_commit == 0) begin
          fail("token commit that the model did not expect");
        end else begin
          check_commit_outputs();
          expect_commit = 0;
        end
        change_commit();
      end else if (expect_commit != 0) begin
        if (--expect_commit == 0) fail("the commit did not show within the window");
      end
      if (!token_commit && (accepted != '0 || rejected != '0))
        fail("accepted or rejected outside a commit");

      check_parks();
      if (squash_req != '0 || squash_event) fail("squash request outside adaptive parallel mode");
      change_cycle();

      if (run_active != (m_active && !run_done) && !(m_active && run_cycles == 0))
        fail($sformatf("run active %0d, model %0d", run_active, m_active));
      check_run_done();

      // Pulses end
      end_pulses();

      // Faults, before the scheduler acts, so an aborted step never retires
      planned_fault = -1;
      if (planned_read_faults) begin
        int entry;
        planned_fault = run_planned_faults < 6 ? offered_read_ctx() : -1;
        if (planned_fault >= 0 && $urandom_range(3, 0) == 0) begin
          stat_offered_read_faults++;
        end else if (planned_fault >= 0) begin
          planned_fault = -1;
        end else if ((h_busy || hist_req_valid) && run_planned_faults < 6) begin
          for (int ctx = 0; ctx < NumCtx; ctx++) begin
            if (planned_read(ctx, entry) && $urandom_range(31, 0) == 0) planned_fault = ctx;
          end
        end
        if (planned_fault < 0 && h_busy && !h_rsp.write && h_timer == 1 && read_owner >= 0 &&
            run_planned_faults < 6 && $urandom_range(
                1, 0
            ) == 0) begin
          planned_fault = read_owner;
          stat_response_faults++;
        end
        if (planned_fault < 0 && start_fault_at == int'(cycle)) begin
          planned_fault = start_fault_ctx;
          stat_start_faults++;
        end
        if (planned_fault >= 0) begin
          stat_planned_read_faults++;
          run_planned_faults++;
        end
      end

      // The run's park of a context whose read waits behind another access. A read planned for a
      // few cycles has reached the controller's plan, and the port answers the access it holds
      // only after the squash done.
      park_fault = 1'b0;
      if (planned_read_parks) begin
        int entry;
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          plan_age[ctx] = planned_read(ctx, entry) && !r_taken[ctx] ? plan_age[ctx] + 1 : 0;
        end
        if (planned_fault < 0 && run_park_ctx >= 0 && h_busy &&
            (h_rsp.write || h_read_owner == NumCtx - 1 - run_park_ctx) &&
            plan_age[run_park_ctx] >= 3 && abort_timer[run_park_ctx] == 0) begin
          park_fault = $urandom_range(2, 0) == 0;
          if (park_fault) planned_fault = run_park_ctx;
        end
      end
      if (hist_read_fault_valid) begin
        if (hist_fail == 0) begin
          fail("history read fault without a failing history");
        end else if (!h_expect_fault) begin
          fail($sformatf(
               "history read fault %p after %0d errors in a row", hist_read_fault, h_fail_count));
        end else begin
          if (hist_read_fault !== h_expect)
            fail($sformatf("history read fault %p, expected %p", hist_read_fault, h_expect));
          h_expect_fault = 1'b0;
          planned_fault  = int'(hist_read_fault.ctx);
          stat_hist_read_faults++;
          run_read_faults++;
        end
      end else if (h_expect_fault && cycle > h_expect_deadline) begin
        fail("no history read fault after the third error in a row");
        h_expect_fault = 1'b0;
      end
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        fault_now[ctx] = 1'b0;
        if (abort_timer[ctx] != 0) begin
          if (--abort_timer[ctx] == 0) begin
            squash_done[ctx]   <= 1'b1;
            retry_allowed[ctx] <= abort_retry[ctx];
            m_abort[ctx] = 1'b0;
            r_taken[ctx] = 1'b0;
            if (abort_retry[ctx]) pend_active = 1'b0;
            restart_from[ctx] = abort_retry[ctx] && !m_stopping ? cycle : 0;
            if (!abort_retry[ctx]) begin
              m_parked[ctx] = 1'b1;
              p_cycle[ctx] = cycle;
              expect_parked[ctx] = 4;
              stat_parks++;
              if (park_serial[ctx] == h_serial && h_busy) begin
                stat_waiting_parks++;
                run_waiting_parks++;
              end
            end
            park_serial[ctx] = -1;
          end
        end else if (planned_fault == ctx || m_active && run_faults && !m_parked[ctx] &&
                     !m_abort[ctx] && ((read_fault_ctx == ctx && h_busy) || random_fault_due(
                ctx
            ))) begin
          if (read_fault_ctx == ctx) begin
            read_fault_ctx = -1;
            stat_read_faults++;
          end
          fault_now[ctx] = 1'b1;
          fault_abort[ctx] <= 1'b1;
          length_event_at = cycle;
          epoch[ctx] <= epoch[ctx] + epoch_t'(1);
          if (cmd_valid && !cmd_ready && s_cmd_owner == ctx) begin
            cmd_valid <= 1'b0;
            cmd_dropped = 1'b1;
          end
          sched_kill(ctx);
          model_abort(ctx);
          abort_timer[ctx] = $urandom_range(50, 4);
          abort_retry[ctx] = $urandom_range(9, 0) != 0;
          // The first read fault of a run is relaunched and the second parks
          if (hist_fail != 0) begin
            abort_retry[ctx] = run_read_faults < 2;
            h_fail_count = 0;
          end
          if (park_fault && ctx == planned_fault) begin
            abort_retry[ctx] = 1'b0;
            abort_timer[ctx] = $urandom_range(8, 4);
            if (h_timer < abort_timer[ctx] + 3) h_timer = abort_timer[ctx] + $urandom_range(8, 3);
            park_serial[ctx] = h_serial;
            run_park_ctx = -1;
          end
          stat_faults++;
        end
      end

      // Scheduler, one END a cycle
      issue_end(hold_draft_end, retired);

      // The controller applies a commit in the cycle after the history answer reaches it, after
      // an END of that cycle, so the model does the same here
      if (commit_due) begin
        commit_due = 1'b0;
        model_commit();
      end

      // Beats and HANDOFF commands
      issue_beat($urandom_range(1, 0), fault_now);
      issue_handoff(cmd_valid && !cmd_ready && !cmd_dropped, fault_now);
      cmd_dropped = 1'b0;

      // History responses. Until the run's park, the answer to a read of the other context waits
      // up to 1000 cycles, about a target step of the largest vocabulary, for the context to be
      // parked to plan its own read behind it.
      if (h_busy) begin
        if (h_timer == 1 && park_hold()) begin
          h_held++;
        end else if (--h_timer == 0) begin
          hist_rsp_valid <= 1'b1;
          hist_rsp <= h_rsp;
          h_busy = 1'b0;
          hist_respond();
          if (hist_fail != 0 && !h_rsp.write) begin
            if (!h_rsp.error) begin
              if (h_fail_count == 2) stat_recovered_reads++;
              h_fail_count = 0;
            end else if (++h_fail_count == 3) begin
              h_expect_fault = 1'b1;
              h_expect_deadline = cycle + 8;
              h_expect = '{
                  ctx: ctx_t'(Target),
                  epoch: epoch[Target],
                  cause: run_decerr ? FaultAxiDecerr : FaultAxiSlverr,
                  addr: h_rsp.error_addr
              };
            end
          end
        end
      end

      // Handshake readiness
      drive_ready();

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
          length_event_at = cycle;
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
                "tb_fn_spec: %0d faults (%0d during a history read), %0d parks, %0d history errors, %0d split at the ring end, %0d catch-up steps",
                stat_faults, stat_read_faults, stat_parks, stat_hist_errors, stat_wraps,
                stat_catch_up);
            $display("tb_fn_spec: stops by EOS %0d, by limit %0d, by STOP %0d, %0d ignored starts",
                     stat_eos_stops, stat_limit_stops, stat_user_stops, stat_ignored_starts);
            $display("tb_fn_spec: %0d verifies launched in the cycle of a draft abort",
                     stat_verifies_at_draft_abort);
            $display(
                "tb_fn_spec: %0d history reads taken just after their context's abort, %0d of no known context",
                stat_reads_after_abort, stat_unowned_reads);
            // A pulse driven at one edge is seen by the controller in the next cycle, and its
            // launch is seen here one edge after it rises, so one edge is taken off
            $display("tb_fn_spec: fastest relaunch offered %0d cycles after squash done",
                     restart_best - 1);
            if (zero_commit) begin
              $display(
                  "tb_fn_spec: MAX_TOKENS set to GENERATED under %0d target steps, %0d commits of zero tokens",
                  stat_zero_limits, stat_zero_commits);
              if (stat_zero_commits == 0) fail("no commit of zero tokens");
            end
            if (planned_read_faults) begin
              $display(
                  "tb_fn_spec: %0d aborts with a history read planned, %0d of them while the read was shown and not taken, %0d as its answer came, %0d just after START",
                  stat_planned_read_faults, stat_offered_read_faults, stat_response_faults,
                  stat_start_faults);
              if (stat_offered_read_faults == 0)
                fail("no abort while a planned history read was shown");
            end
            if (hist_fail != 0) begin
              $display("tb_fn_spec: %0d history read faults, %0d reads answered after two errors",
                       stat_hist_read_faults, stat_recovered_reads);
              if (hist_fail == 1 && stat_hist_read_faults != 2 * runs)
                fail($sformatf(
                     "%0d history read faults in %0d runs, expected two a run",
                     stat_hist_read_faults,
                     runs
                     ));
              if (hist_fail == 2 && stat_recovered_reads == 0)
                fail("no read answered after two errors");
            end
            if (planned_read_parks) begin
              $display(
                  "tb_fn_spec: %0d parks while a planned history read waited behind another access",
                  stat_waiting_parks);
            end
            if (seed_clamp) begin
              $display("tb_fn_spec: %0d first draft steps at PROMPT_LEN - 1 below a longer seed",
                       stat_seed_steps);
              if (stat_seed_steps == 0) fail("coverage: no draft step at PROMPT_LEN - 1");
            end
            if (!big && !mode_change && hist_fail == 0 && !seed_clamp && !planned_read_parks &&
                restart_best - 1 > 2)
              fail("no relaunch within 2 cycles of squash done");
            // The zero-commit runs end early, so few of them reach the end of the ring
            if (hist_fail == 2 && stat_commits == 0) fail("coverage: no commits");
            if (hist_fail == 0 && (stat_commits == 0 || (!big && !mode_change && !seed_clamp &&
                !planned_read_parks && (
                stat_verifies == 0 || (stat_wraps == 0 && !zero_commit) || stat_faults == 0))))
              fail("coverage: no commits, verifies, ring splits or faults");
            finish_test("tb_fn_spec");
          end else begin
            start_run();
            idle_cycles = 0;
          end
        end
      end
    end
  end

endmodule
