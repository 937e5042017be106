// Testbench of adaptive parallel drafting in the speculation controller
module tb_fn_spec_parallel;

  import fn_pkg::*;
  import fn_regs_pkg::*;
  import spec_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 30_000_000;
  localparam int RunCycleLimit = 300_000;

  typedef enum {
    ScenarioParallel,
    ScenarioFaults,
    ScenarioSwitch,
    ScenarioChanges,
    ScenarioWindowPark
  } scenario_e;

  // Runs of the window park scenario, in turn, and the steps of each
  typedef enum {
    ParkWindowFault,
    ParkRecover,
    ParkPortBusy,
    ParkAbortRace
  } park_case_e;

  typedef enum {
    PhaseWait,
    PhaseFailing,
    PhaseFaulted,
    PhaseArming,
    PhaseHeld,
    PhaseRace,
    PhaseParkedHeld,
    PhaseParked,
    PhaseLoaded,
    PhaseSwitched
  } park_phase_e;

  `include "spec_tb_harness.svh"

  // Settings
  scenario_e scenario;

  // Per-run settings
  int depth;
  int target_delay;
  int draft_delay;

  // Token oracle. The target's next token depends on the position and the input token only, so
  // the token stream is the target-only stream whatever the drafts do. The draft's also depends
  // on its window floor, as a model with a shorter window would.
  function automatic token_t target_next(int unsigned position, token_t token);
    int unsigned h;
    h = mix(position, 32'(token), salt);
    if (run_cfg.eos_enable && (h >> 8) % 23 == 0) return run_cfg.eos_id;
    return token_t'(h % vocabulary);
  endfunction

  function automatic token_t draft_next(int unsigned position, token_t token, int unsigned floor);
    int unsigned h;
    h = mix(position, 32'(token), salt ^ 32'h5BD1_E995 ^ (floor * 32'h0100_0193));
    if (h % 100 < accept_percent) return target_next(position, token);
    return token_t'((32'(target_next(position, token)) + 1 + (h >> 16) % 5) % vocabulary);
  endfunction

  // Run model of dv/model/fn_spec.py in adaptive parallel mode: the target launches it makes,
  // and the accepted, rejected and squashed counts
  typedef struct {
    int position;
    int count;
    token_t tokens[TokenLanes];
  } target_launch_t;

  target_launch_t x_launches[$];
  int x_accepted, x_rejected, x_squashes;

  function automatic void draft_from(int position, token_t token, int count, ref token_t out[$]);
    for (int index = 0; index < count; index++) begin
      token = draft_next(position, token, 0);
      out.push_back(token);
      position++;
    end
  endfunction

  function automatic int model_commit_list(ref token_t history[$], input token_t tokens[$],
                                           ref bit done);
    token_t kept[$];
    int generated_now;
    generated_now = history.size() - prompt_len;
    foreach (tokens[index]) begin
      if (run_cfg.max_tokens != 0 && generated_now + kept.size() >= int'(run_cfg.max_tokens)) break;
      kept.push_back(tokens[index]);
      if (run_cfg.eos_enable && tokens[index] == run_cfg.eos_id) break;
    end
    foreach (kept[index]) history.push_back(kept[index]);
    generated_now = history.size() - prompt_len;
    if ((run_cfg.max_tokens != 0 && generated_now >= int'(run_cfg.max_tokens)) ||
        (run_cfg.eos_enable && kept.size() != 0 && kept[kept.size()-1] == run_cfg.eos_id))
      done = 1'b1;
    return kept.size();
  endfunction

  function automatic void model_expect();
    token_t history[$];
    token_t ahead[$];
    bit done;
    int limit;
    x_launches.delete();
    x_accepted = 0;
    x_rejected = 0;
    x_squashes = 0;
    done = 1'b0;
    for (int index = 0; index < prompt_len; index++) history.push_back(stream_at(index));
    for (int start = 0; start < prompt_len; start += 8) begin
      target_launch_t step;
      step.position = start;
      step.count = prompt_len - start < 8 ? prompt_len - start : 8;
      for (int lane = 0; lane < step.count; lane++) step.tokens[lane] = history[start+lane];
      x_launches.push_back(step);
    end
    begin
      token_t first[$];
      first.push_back(target_next(prompt_len - 1, history[prompt_len-1]));
      void'(model_commit_list(history, first, done));
    end
    limit = 10000;
    while (!done && limit > 0) begin
      int lt, a, count;
      token_t c, bonus;
      token_t drafts[$];
      token_t verify[TokenLanes];
      token_t candidates[$];
      target_launch_t step;
      bit continuing;
      limit--;
      lt = history.size() - 1;
      c  = history[lt];
      if (ahead.size() != 0) drafts = ahead;
      else draft_from(lt, c, depth, drafts);
      ahead.delete();
      step.position = lt;
      step.count = drafts.size() + 1;
      step.tokens[0] = c;
      foreach (drafts[index]) step.tokens[index+1] = drafts[index];
      x_launches.push_back(step);
      for (int lane = 0; lane < step.count; lane++)
      verify[lane] = target_next(lt + lane, step.tokens[lane]);
      a = 0;
      while (a < drafts.size() && drafts[a] == verify[a]) a++;
      bonus = verify[a];
      x_accepted += a;
      x_rejected += drafts.size() - a;
      continuing = 1'b0;
      if (a == drafts.size()) begin
        token_t extra[$];
        draft_from(lt + drafts.size(), drafts[drafts.size()-1], depth, extra);
        if (extra[0] == bonus) begin
          continuing = 1'b1;
          for (int index = 1; index < extra.size(); index++) ahead.push_back(extra[index]);
          draft_from(lt + drafts.size() + extra.size(), extra[extra.size()-1], 1, ahead);
        end else begin
          x_squashes++;
        end
      end else begin
        x_squashes++;
      end
      for (int index = 0; index < a; index++) candidates.push_back(drafts[index]);
      candidates.push_back(bonus);
      count = model_commit_list(history, candidates, done);
      if (count < a + 1) ahead.delete();
    end
  endfunction

  // Controller model, from the specification
  bit m_stopping;
  bit m_prompt_done;
  int m_lt;
  int m_previous_lt;
  int m_gen;
  token_t m_c;
  int m_v;
  int m_floor;
  int m_previous_floor;
  bit m_v_known;
  bit m_parked[NumCtx];
  bit m_abort[NumCtx];
  int m_sum_accepted, m_sum_rejected, m_squashes, m_stop_squashes;

  // Draft KV cache: the input token each position was last written with, or -1 when a step that
  // was stopped may have left it half written
  int m_kv[int];
  int m_round_depth[int];

  // Steps in the scheduler model
  bit s_chain[NumCtx];
  bit s_ignored[NumCtx];
  bit s_garbage[NumCtx];
  bit s_parallel[NumCtx];

  // Aborts in the scheduler model
  int d_timer[NumCtx];
  bit d_fault[NumCtx];
  bit d_retry[NumCtx];

  // Last draft retirement, for a commit that lands in the same cycle
  int r_cycle;
  int r_previous_v;
  int r_position;
  bit r_chain;

  // Commit in flight
  bit pc_cut;
  bit pc_parallel;
  int commit_at;
  int expect_commit_at;
  int e_v;
  int squash_expected_at;
  bit squash_allowed;
  int fault_at_commit;
  int merge_at;
  int parallel_seen;

  // Program switch
  bit w_pending;
  bit w_race;
  int w_load_at = -1;
  int w_verifies;
  int stat_switches, stat_races;
  int stat_dropped_switches = 0;

  // Window park scenario. A run of the first case fails every history read from its program load
  // on, with the floor at zero or past entry 8, so the window's third failed read faults the
  // draft, which the abort then parks. A run of the second case holds the history port on a
  // commit write across the load, so the window's first read still waits when an abort with no
  // retry parks the draft. From the fault or the park to the end of the run no history read may
  // go out, and the next run must switch programs again. With +park_race the parking runs are of
  // a third case instead. Their reads fail as in the first, but the draft is aborted for another
  // cause at the load's start, so the window goes on reading during the abort, and the squash done
  // that parks the draft comes in the cycle in which its third failed read comes back.
  bit park_race;
  park_case_e p_case;
  park_phase_e p_phase;
  int p_load_lt;
  int p_errors;
  int p_fault_at;
  int p_release_at;
  int p_park_lt;
  int p_commits;
  int p_reads;
  bit p_read_seen;
  bit p_waiting_seen;
  bit h_expect_fault;
  int h_expect_deadline;
  fault_t h_expect;
  int stat_window_faults = 0;
  int stat_window_parks = 0;
  int stat_waiting_parks = 0;
  int stat_race_parks = 0;
  int stat_recovered_switches = 0;

  // Statistics
  int stat_runs, stat_verifies, stat_squashes, stat_squash_merged, stat_squash_dropped;
  int stat_reject_first, stat_faults, stat_parks, stat_continued, stat_draft_ahead;
  int stat_draft_behind, stat_commits;
  int restart_from = 0;
  int restart_best = 1000;
  int restart_worst = 0;

  function automatic int window_of();
    return (1 << cap_log2) - 16;
  endfunction

  function automatic int history_end();
    return m_prompt_done ? m_lt : prompt_len - 1;
  endfunction

  // A committed entry or the draft's own chain above it
  function automatic int chain_token(int position);
    if (position <= history_end()) return int'(stream_at(position));
    if (!m_kv.exists(position - 1) || m_kv[position-1] < 0) return -1;
    return int'(draft_next(position - 1, token_t'(m_kv[position-1]), m_floor));
  endfunction

  // A draft step attends to the window [max(F, P - W + 1), P) and must find there the committed
  // tokens and, above Lt, its own chain
  function automatic void check_draft_inputs(step_t step);
    int first;
    int previous;
    first = int'(step.position) - window_of() + 1;
    if (first < int'(step.floor)) first = int'(step.floor);
    for (int position = first; position < int'(step.position); position++) begin
      int expected;
      expected = chain_token(position);
      if (!m_kv.exists(
              position
          ) || m_kv[position] < 0 || expected < 0 || m_kv[position] != expected) begin
        fail($sformatf(
             "draft step at %0d attends to position %0d holding %0d, expected %0d (Lt %0d)",
             step.position,
             position,
             m_kv.exists(
                 position
             ) ? m_kv[position] : -2,
             expected,
             m_lt
             ));
        return;
      end
    end
    previous = int'(step.position) > 0 && m_kv.exists(int'(step.position) - 1) ?
        m_kv[int'(step.position)-1] : -1;
    for (int lane = 0; lane < int'(step.tokens); lane++) begin
      int position, expected;
      position = int'(step.position) + lane;
      if (position <= history_end()) expected = int'(stream_at(position));
      else if (previous < 0) expected = -1;
      else expected = int'(draft_next(position - 1, token_t'(previous), m_floor));
      if (expected < 0 || int'(step.token_ids[lane]) != expected) begin
        fail($sformatf(
             "draft step at %0d lane %0d carries %0d, expected %0d (Lt %0d)",
             step.position,
             lane,
             step.token_ids[lane],
             expected,
             m_lt
             ));
        return;
      end
      previous = int'(step.token_ids[lane]);
    end
  endfunction

  // Whether a chain step at the position was drafted from a token that the commit contradicts
  function automatic bit chain_broken(int old_lt, int new_lt, int position, token_t input_token);
    int last;
    last = position < new_lt ? position : new_lt;
    for (int entry = old_lt + 1; entry <= last; entry++) begin
      int token;
      token = entry == position ? int'(input_token) : (m_kv.exists(entry) ? m_kv[entry] : -1);
      if (token != int'(stream_at(entry))) return 1'b1;
    end
    return 1'b0;
  endfunction

  bit trace;

  function automatic void model_launch(int ctx, step_t step);
    if (trace)
      $display(
          "%0d launch ctx %0d P %0d n %0d F %0d tok0 %0d (Lt %0d V %0d mode %0d)",
          cycle,
          ctx,
          step.position,
          step.tokens,
          step.floor,
          step.token_ids[0],
          m_lt,
          m_v,
          run_cfg.mode
      );
    if (!m_active) fail("launch outside a run");
    if (m_abort[ctx] || m_parked[ctx]) fail($sformatf("launch of ctx %0d while aborted", ctx));
    if (s_phase[ctx] != SchedIdle || d_timer[ctx] != 0)
      fail($sformatf("launch of ctx %0d while the scheduler still runs it", ctx));
    s_chain[ctx] = 1'b0;
    s_ignored[ctx] = 1'b0;
    s_garbage[ctx] = 1'b0;
    // The controller reads the mode when it plans, a few cycles before the launch
    s_parallel[ctx] = run_cfg.mode == ModeParallel || cycle - parallel_seen < 16;

    if (ctx == Target) begin
      if (step.floor != '0) fail("target step with a window floor");
      if (int'(step.position) != m_lt)
        fail($sformatf("target at %0d, committed %0d", step.position, m_lt));
      if (!m_prompt_done) begin
        for (int lane = 0; lane < int'(step.tokens); lane++)
        if (step.token_ids[lane] != stream_at(m_lt + lane)) fail("prompt step token");
      end else begin
        if (step.token_ids[0] != m_c) fail("decode input is not the last committed token");
        if (step.tokens > 4'd1) begin
          int k;
          bit match_now, match_before;
          token_t token_now, token_before;
          k = int'(step.tokens) - 1;
          stat_verifies++;
          if (scenario == ScenarioChanges) begin
            if (!m_round_depth.exists(m_lt) || m_round_depth[m_lt] != k)
              fail($sformatf(
                   "verify of depth %0d at %0d, round started with depth %0d",
                   k,
                   m_lt,
                   m_round_depth.exists(
                       m_lt
                   ) ? m_round_depth[m_lt] : -1
                   ));
          end else if (k != depth) begin
            fail($sformatf("verify of depth %0d, RUN_CFG depth %0d", k, depth));
          end
          // The drafts are the chain from c, under the floor they were drafted with
          match_now = 1'b1;
          match_before = 1'b1;
          token_now = m_c;
          token_before = m_c;
          for (int lane = 1; lane <= k; lane++) begin
            token_now = draft_next(m_lt + lane - 1, token_now, m_floor);
            token_before = draft_next(m_lt + lane - 1, token_before, m_previous_floor);
            if (step.token_ids[lane] != token_now) match_now = 1'b0;
            if (step.token_ids[lane] != token_before) match_before = 1'b0;
          end
          if (!match_now && !match_before)
            fail($sformatf("verify at %0d carries wrong drafts", m_lt));
        end
      end
      if (scenario == ScenarioParallel) begin
        if (x_launches.size() == 0) begin
          fail("target launch that the run model does not make");
        end else begin
          target_launch_t expected;
          expected = x_launches.pop_front();
          if (expected.position != int'(step.position) || expected.count != int'(step.tokens))
            fail($sformatf(
                 "target launch of %0d at %0d, the run model launches %0d at %0d",
                 step.tokens,
                 step.position,
                 expected.count,
                 expected.position
                 ));
          for (int lane = 0; lane < expected.count && lane < int'(step.tokens); lane++)
          if (expected.tokens[lane] != step.token_ids[lane])
            fail($sformatf("target launch lane %0d differs from the run model", lane));
        end
      end
    end else begin
      bit switch_step;
      if (run_cfg.mode == ModeTargetOnly && scenario == ScenarioChanges)
        fail("draft launch in target-only mode");
      switch_step = 1'b0;
      if (w_pending) begin
        int floor_now, floor_before;
        floor_now = m_lt > window_of() ? m_lt - window_of() : 0;
        floor_before = m_previous_lt > window_of() ? m_previous_lt - window_of() : 0;
        if (step.floor == step.position && (int'(step.floor) == floor_now ||
                                            int'(step.floor) == floor_before)) begin
          switch_step = 1'b1;
          if (w_race) stat_races++;
          w_pending = 1'b0;
          w_race = 1'b0;
          m_kv.delete();
          m_previous_floor = m_floor;
          m_floor = int'(step.floor);
          m_v = m_floor;
          stat_switches++;
          if (p_phase == PhaseLoaded) p_phase = PhaseSwitched;
        end else if (!w_race) begin
          // The load completed while this launch waited: it runs the new program with the old
          // floor, and the controller must ignore it and move the floor afterwards
          w_race = 1'b1;
          s_ignored[ctx] = 1'b1;
          s_garbage[ctx] = 1'b1;
          m_kv.delete();
          m_v_known = 1'b0;
          return_step(ctx, step);
          return;
        end else begin
          fail($sformatf(
               "draft launch at %0d floor %0d after a switch, expected the floor %0d or %0d",
               step.position,
               step.floor,
               floor_now,
               floor_before
               ));
        end
      end
      if (!switch_step && int'(step.floor) != m_floor)
        fail($sformatf("draft floor %0d, expected %0d", step.floor, m_floor));
      check_draft_inputs(step);
      if (int'(step.position) > m_v && m_v_known)
        fail($sformatf("draft step at %0d past its valid length %0d", step.position, m_v));
      s_chain[ctx] = m_prompt_done && int'(step.position) >= m_lt && step.tokens == 4'd1;
      if (s_chain[ctx]) begin
        m_round_depth[int'(step.position)] = int'(run_cfg.depth);
        if (int'(step.position) - m_lt > 7) stat_draft_ahead++;
      end
    end
    return_step(ctx, step);
  endfunction

  // The argmax a draft step must produce in one lane
  function automatic token_t draft_result(step_t step, int lane);
    return draft_next(step.position + lane, step.token_ids[lane], step.floor);
  endfunction

  // Start the step in the scheduler model
  function automatic void return_step(int ctx, step_t step);
    sched_start(ctx, step, ctx == Target ? target_delay : draft_delay);
  endfunction

  // The step is stopped where it stands, and a draft step may have written part of its KV
  function automatic void sched_kill(int ctx);
    if (s_phase[ctx] == SchedIdle) return;
    if (s_phase[ctx] == SchedBeats || s_phase[ctx] == SchedDelay) begin
      s_stale_beats[ctx] = $urandom_range(4, 0);
      s_stale_epoch[ctx] = epoch[ctx];
    end
    if (ctx == Draft) begin
      for (int lane = 0; lane < int'(s_step[ctx].tokens); lane++)
      m_kv[int'(s_step[ctx].position)+lane] = -1;
    end
    s_phase[ctx] = SchedIdle;
  endfunction

  function automatic void model_retire(int ctx);
    step_t step;
    int offered, count;
    step = s_step[ctx];
    if (trace)
      $display(
          "%0d END ctx %0d P %0d ignored %0d kv_len %0d",
          cycle,
          ctx,
          step.position,
          s_ignored[ctx],
          kv_len[Draft]
      );
    if (ctx == Draft) begin
      for (int lane = 0; lane < int'(step.tokens); lane++)
      m_kv[int'(step.position)+lane] = s_garbage[ctx] ? -1 : int'(step.token_ids[lane]);
      if (s_ignored[ctx]) return;
      r_cycle = cycle;
      r_previous_v = m_v;
      r_position = int'(step.position);
      r_chain = s_chain[ctx];
      m_v = int'(step.position) + int'(step.tokens);
      return;
    end

    if (!m_prompt_done && int'(step.position) + int'(step.tokens) < prompt_len) begin
      m_lt = step.position + step.tokens;
      return;
    end

    count = size_commit(step, !m_prompt_done, m_gen, offered);
    pc_parallel = m_prompt_done && s_parallel[ctx] && pc_depth != 0;
    if (count == 0) begin
      m_stopping = 1'b1;
      return;
    end
    pc_cut = count < offered;
  endfunction

  // The commit lands in the cycle after the history answer reaches the controller, after the
  // END and the launch of that cycle
  function automatic void model_commit();
    int old_lt;
    bit broken;
    old_lt = m_lt;
    m_previous_lt = m_lt;
    m_lt = pc_lt;
    m_gen = pc_gen;
    m_c = pc_c;
    m_prompt_done = 1'b1;
    if (pc_stop) m_stopping = 1'b1;
    pc_valid = 1'b0;
    stat_commits++;
    if (p_phase == PhaseParked) p_commits++;
    if (trace)
      $display(
          "%0d commit Lt %0d -> %0d a %0d k %0d par %0d cut %0d",
          cycle,
          old_lt,
          m_lt,
          pc_accepted,
          pc_depth,
          pc_parallel,
          pc_cut
      );

    squash_expected_at = 0;
    squash_allowed = 1'b0;
    if (pc_parallel) begin
      // A draft retirement in this cycle is ignored when it was drafted from a wrong token
      if (r_cycle == cycle - 1 && r_chain && r_position >= m_lt && (pc_cut || chain_broken(
              old_lt, m_lt, r_position, token_t'(m_kv[r_position])
          )))
        m_v = r_previous_v;
      broken = m_v > m_lt && (pc_cut || chain_broken(old_lt, m_lt, m_v, 0));
      if (broken) m_v = m_lt;
      if (s_phase[Draft] != SchedIdle && s_chain[Draft] && !s_ignored[Draft] &&
          int'(s_step[Draft].position) >= m_lt && (pc_cut || chain_broken(
              old_lt, m_lt, int'(s_step[Draft].position), s_step[Draft].token_ids[0]
          ))) begin
        squash_expected_at = cycle + 1;
        squash_allowed = 1'b1;
        // A commit cut by MAX_TOKENS or EOS ends the run, and the draft step is stopped too
        if (pc_cut) m_stop_squashes++;
        s_ignored[Draft] = 1'b1;
        if (pc_accepted == 0) stat_reject_first++;
      end
      if (pc_accepted == pc_depth && !broken) stat_continued++;
    end else begin
      if (m_v > m_lt) m_v = m_lt;
      if (s_phase[Draft] != SchedIdle && s_chain[Draft]) s_ignored[Draft] = 1'b1;
    end

    expect_commit_at = cycle + 1;
    e_lt = m_lt;
    e_gen = m_gen;
    e_accepted = pc_depth != 0 ? pc_accepted : 0;
    e_rejected = pc_depth != 0 ? pc_depth - pc_accepted : 0;
    e_v = m_v;
    m_sum_accepted += e_accepted;
    m_sum_rejected += e_rejected;
  endfunction

  // A switch's catch-up taken in the cycle of a draft abort is dropped with the abort, but the
  // bank has switched, so the floor moves all the same and the valid length follows it
  function automatic void model_dropped_switch(step_t step);
    int floor_now, floor_before;
    if (!w_pending || step.floor != step.position) return;
    floor_now = m_lt > window_of() ? m_lt - window_of() : 0;
    floor_before = m_previous_lt > window_of() ? m_previous_lt - window_of() : 0;
    if (int'(step.floor) != floor_now && int'(step.floor) != floor_before) return;
    if (trace) $display("%0d switch to floor %0d dropped by the abort", cycle, step.floor);
    if (w_race) stat_races++;
    w_pending = 1'b0;
    w_race = 1'b0;
    m_kv.delete();
    m_previous_floor = m_floor;
    m_floor = int'(step.floor);
    m_v = m_floor;
    stat_switches++;
    stat_dropped_switches++;
  endfunction

  function automatic void draft_abort_clamp();
    int limit;
    limit = m_prompt_done ? m_lt : prompt_len;
    if (m_v > limit) m_v = limit;
  endfunction

  function automatic void model_abort(int ctx);
    if (trace) $display("%0d fault ctx %0d", cycle, ctx);
    sched_kill(ctx);
    m_abort[ctx] = 1'b1;
    if (ctx == Draft) draft_abort_clamp();
  endfunction

  // History client model
  function automatic void hist_accept(hist_req_t request);
    int index, count;
    index = int'(request.addr - run_cfg.hist_base) >>> 2;
    count = int'(request.count);
    if (h_busy) fail("second history request while one is outstanding");
    if (index < 0 || index > ring_mask() || index + count > ring_mask() + 1)
      fail("history request outside the ring");
    h_busy = 1'b1;
    h_timer = $urandom_range(12, 1);
    h_rsp = '0;
    h_rsp.write = request.write;
    h_commit_part = 1'b0;
    if (request.write) begin
      int first;
      if (!pc_valid) begin
        fail("history write without a commit due");
        return;
      end
      first = pc_entry + pc_written + pc_in_flight;
      if (index != (first & ring_mask())) fail("history write at the wrong entry");
      take_commit_write(request, first, count);
      for (int lane = 0; lane < count && lane < 8; lane++)
      memory[(index+lane)&ring_mask()] = request.data[lane];
    end else begin
      for (int lane = 0; lane < 8; lane++)
      h_rsp.data[lane] = lane < count ? memory[(index+lane)&ring_mask()] : $urandom;
      if (p_case inside {ParkWindowFault, ParkAbortRace} && p_phase != PhaseWait) begin
        h_rsp.error = 1'b1;
        h_rsp.error_addr = request.addr;
      end
      if (p_phase == PhaseLoaded) p_reads++;
    end
  endfunction

  // Run settings
  function automatic void configure_run();
    run_cfg = '0;
    run_cfg.mode = ModeParallel;
    depth = $urandom_range(7, 1);
    run_cfg.depth = 3'(depth);
    vocabulary = $urandom_range(40, 6);
    salt = $urandom;
    case ($urandom_range(
        3, 0
    ))
      0: accept_percent = $urandom_range(30, 0);
      1: accept_percent = $urandom_range(100, 85);
      default: accept_percent = $urandom_range(100, 0);
    endcase
    run_cfg.eos_enable = $urandom_range(3, 0) == 0;
    run_cfg.eos_id = token_t'($urandom_range(vocabulary - 1, 0));
    run_cfg.max_tokens = $urandom_range(90, 20);
    prompt_len = $urandom_range(40, 1);
    ring_log2 = $urandom_range(8, 7);
    run_cfg.hist_size_log2 = 5'(ring_log2);
    run_cfg.hist_base = {8'($urandom), 30'($urandom), 2'b00};
    run_cfg.prompt_len = prompt_len;
    kv_seed_len = '0;
    bank_valid = 2'b11;
    cap_log2 = 4'($urandom_range(8, 6));

    // Step latencies: the draft well ahead, well behind, or either by turns
    case ($urandom_range(
        2, 0
    ))
      0: begin
        target_delay = $urandom_range(200, 60);
        draft_delay  = $urandom_range(4, 0);
      end
      1: begin
        target_delay = $urandom_range(4, 0);
        draft_delay  = $urandom_range(120, 30);
      end
      default: begin
        target_delay = $urandom_range(60, 0);
        draft_delay  = $urandom_range(60, 0);
      end
    endcase
    case (scenario)
      ScenarioFaults: fault_rate = $urandom_range(6000, 1500);
      ScenarioSwitch: fault_rate = $urandom_range(20000, 8000);
      default: fault_rate = 0;
    endcase
    if (scenario == ScenarioChanges) run_cfg.mode = spec_mode_e'($urandom_range(2, 1));
    if (scenario == ScenarioWindowPark) configure_park();
    seed_history();
    if (scenario == ScenarioParallel) model_expect();
  endfunction

  // A parked run goes on long enough for the floor to move well past the park, so it has no EOS
  // and runs its target steps quickly. It drafts without error in the first case, because a
  // squash done would clear the window's count of failed reads.
  function automatic void configure_park();
    case (run_index % 4)
      0: p_case = park_race ? ParkAbortRace : ParkWindowFault;
      2: p_case = park_race ? ParkAbortRace : ParkPortBusy;
      default: p_case = ParkRecover;
    endcase
    run_cfg.eos_enable = 1'b0;
    if (p_case == ParkRecover) begin
      run_cfg.max_tokens = $urandom_range(120, 60);
    end else begin
      run_cfg.max_tokens = $urandom_range(260, 200);
      cap_log2 = 4'd6;
      target_delay = $urandom_range(30, 0);
      draft_delay = $urandom_range(30, 0);
    end
    if (p_case inside {ParkWindowFault, ParkAbortRace}) accept_percent = 100;
    p_load_lt = p_case != ParkRecover && $urandom_range(1, 0) ?
        window_of() + $urandom_range(40, 8) : 0;
    w_load_at = -1;
  endfunction

  function automatic void model_start();
    m_active = 1'b1;
    m_stopping = 1'b0;
    m_prompt_done = 1'b0;
    m_lt = 0;
    m_previous_lt = 0;
    m_gen = 0;
    m_v = 0;
    m_floor = 0;
    m_previous_floor = 0;
    m_v_known = 1'b1;
    m_parked = '{0, 0};
    m_sum_accepted = 0;
    m_sum_rejected = 0;
    m_squashes = 0;
    m_stop_squashes = 0;
    m_kv.delete();
    m_round_depth.delete();
    r_cycle = -10;
    w_pending = 1'b0;
    w_race = 1'b0;
    w_verifies = stat_verifies;
    squash_expected_at = 0;
    expect_commit_at = 0;
    commit_at = 0;
    fault_at_commit = 0;
    merge_at = 0;
    parallel_seen = -100;
    run_cycles = 0;
    p_phase = PhaseWait;
    p_errors = 0;
    p_fault_at = -1;
    p_release_at = -1;
    p_commits = 0;
    p_reads = 0;
    p_read_seen = 1'b0;
    p_waiting_seen = 1'b0;
    h_expect_fault = 1'b0;
    stat_runs++;
  endfunction

  function automatic void check_run_end();
    if (!m_stopping) fail("run done without a stop condition");
    if (pc_valid || s_phase[Target] != SchedIdle) fail("run done with a target step in flight");
    if (committed != 32'(m_lt)) fail($sformatf("COMMITTED %0d, expected %0d", committed, m_lt));
    if (generated != 32'(m_gen)) fail($sformatf("GENERATED %0d, expected %0d", generated, m_gen));
    for (int entry = prompt_len; entry <= m_lt; entry++) begin
      if (entry >= m_lt - ring_mask() && token_t'(memory[entry&ring_mask()]) != stream_at(entry))
        fail($sformatf("history entry %0d differs from the target-only stream", entry));
    end
    if (scenario == ScenarioParallel) begin
      if (x_launches.size() != 0)
        fail($sformatf("%0d target launches of the run model not made", x_launches.size()));
      if (m_sum_accepted != x_accepted || m_sum_rejected != x_rejected)
        fail($sformatf(
             "accepted %0d rejected %0d, the run model %0d and %0d",
             m_sum_accepted,
             m_sum_rejected,
             x_accepted,
             x_rejected
             ));
      if (m_squashes - m_stop_squashes > x_squashes)
        fail($sformatf(
             "%0d squashes before the last commit, more than the run model's %0d",
             m_squashes - m_stop_squashes,
             x_squashes
             ));
    end
    if (scenario == ScenarioWindowPark) check_park_run();
    m_active = 1'b0;
  endfunction

  function automatic void check_park_run();
    case (p_case)
      ParkRecover: begin
        if (p_phase != PhaseSwitched) fail("no program switch in the run after a park");
        else if (p_reads == 0) fail("the window read nothing ahead of the switch");
        else stat_recovered_switches++;
      end
      default: begin
        if (p_phase != PhaseParked) begin
          fail($sformatf("%s run ended in %s", p_case.name(), p_phase.name()));
        end else if (p_commits < 100 || m_lt - p_park_lt < 100) begin
          fail($sformatf(
               "only %0d commits and %0d entries after the park", p_commits, m_lt - p_park_lt));
        end
        if (p_case == ParkPortBusy && !p_waiting_seen)
          fail("coverage: no window read waiting when the draft parked");
        if (p_case == ParkWindowFault) stat_window_parks++;
        if (p_case == ParkPortBusy && p_waiting_seen) stat_waiting_parks++;
        if (p_case == ParkAbortRace) stat_race_parks++;
      end
    endcase
  endfunction

  // The window's fault, answered by the fault unit's abort in the next cycle, and the reads that
  // a faulted or parked draft must not make
  function automatic void check_park_reads();
    if (hist_read_fault_valid) begin
      if (!h_expect_fault) begin
        fail($sformatf(
             "history read fault %p in %s of a %s run, which the model does not expect",
             hist_read_fault,
             p_phase.name(),
             p_case.name()
             ));
      end else begin
        if (hist_read_fault !== h_expect)
          fail($sformatf("history read fault %p, expected %p", hist_read_fault, h_expect));
        h_expect_fault = 1'b0;
        p_fault_at = cycle;
        stat_window_faults++;
      end
    end else if (h_expect_fault && cycle > h_expect_deadline) begin
      fail("no history read fault after the window's third failed read");
      h_expect_fault = 1'b0;
    end
    if (p_phase inside {PhaseFaulted, PhaseParkedHeld, PhaseParked} && hist_req_valid &&
        !hist_req.write && !p_read_seen) begin
      fail($sformatf(
           "history read at entry %0d in %s of a %s run",
           int'(hist_req.addr - run_cfg.hist_base) >>> 2,
           p_phase.name(),
           p_case.name()
           ));
      p_read_seen = 1'b1;
    end
  endfunction

  // Host steps of the window park scenario. Every load here has a start, so the window reads
  // from then on, and a load of a parking run completes well after the park. A load that
  // completed at once could go with a draft launch that waits, and then the window would not
  // read at all. A read that shows while the port is being held is let through, so only a commit
  // write waits there.
  task automatic start_load();
    load_start <= 1'b1;
    w_load_at = cycle +
        (p_case == ParkRecover ? $urandom_range(120, 20) : $urandom_range(300, 150));
  endtask

  task automatic park_host();
    case (p_phase)
      PhaseWait: begin
        if (m_prompt_done && !m_stopping && !w_pending && w_load_at < 0 && m_lt >= p_load_lt &&
            stat_verifies > w_verifies + 1 && !m_abort[Draft] && d_timer[Draft] == 0) begin
          case (p_case)
            ParkWindowFault: begin
              start_load();
              p_phase = PhaseFailing;
            end
            ParkAbortRace: begin
              start_load();
              p_fault_at = cycle + 1;
              p_phase = PhaseRace;
            end
            ParkRecover: begin
              start_load();
              p_phase = PhaseLoaded;
            end
            default: p_phase = PhaseArming;
          endcase
        end
      end
      PhaseArming: begin
        if (hist_req_valid && hist_req.write && !hist_req_ready) begin
          start_load();
          p_fault_at = cycle + $urandom_range(16, 8);
          p_phase = PhaseHeld;
        end
      end
      PhaseParkedHeld: begin
        if (parked[Draft] && dut.u_window.request_q) p_waiting_seen = 1'b1;
        if (cycle >= p_release_at) p_phase = PhaseParked;
      end
      default: ;
    endcase
  endtask

  task automatic park_hold_port();
    if (p_phase inside {PhaseHeld, PhaseParkedHeld} ||
        (p_phase == PhaseArming && !(hist_req_valid && !hist_req.write)))
      hist_req_ready <= 1'b0;
  endtask

  // A fault of the draft during its squash, which merges into it
  task automatic merge_draft_fault();
    fault_abort[Draft] <= 1'b1;
    d_fault[Draft] = 1'b1;
    m_abort[Draft] = 1'b1;
    draft_abort_clamp();
    stat_faults++;
  endtask

  initial begin
    string name;
    if (!$value$plusargs("runs=%d", runs)) runs = 12;
    park_race = $test$plusargs("park_race");
    trace = $test$plusargs("trace");
    if (!$value$plusargs("scenario=%s", name)) name = "parallel";
    case (name)
      "faults": scenario = ScenarioFaults;
      "switch": scenario = ScenarioSwitch;
      "changes": scenario = ScenarioChanges;
      "window_park": scenario = ScenarioWindowPark;
      default: scenario = ScenarioParallel;
    endcase
    drive_idle(7);
    m_active = 1'b0;
    m_abort  = '{0, 0};
    m_parked = '{0, 0};
    d_timer  = '{0, 0};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "FAIL tb_fn_spec_parallel: watchdog");

    if (rst_n && !finished) begin
      bit fault_now[NumCtx];
      int retired;

      // Completion of a HANDOFF
      if (cpl_valid) check_completion('{target_delay / 4, draft_delay / 4});

      // Launches of this cycle
      if (launch_valid && int'(launch.ctx) == Draft && restart_from != 0) begin
        if (cycle - restart_from < restart_best) restart_best = cycle - restart_from;
        if (cycle - restart_from > restart_worst) restart_worst = cycle - restart_from;
        restart_from = 0;
      end
      if (launch_valid && launch_ready && !fault_abort[launch.ctx])
        model_launch(int'(launch.ctx), launch.step);
      if (launch_valid && launch_ready && fault_abort[launch.ctx] && int'(launch.ctx) == Draft)
        model_dropped_switch(launch.step);

      take_handshakes();

      // Commits, squash requests and parks of this cycle
      if (token_commit) begin
        if (cycle != expect_commit_at) begin
          fail("token commit that the model did not expect in this cycle");
        end else begin
          check_commit_outputs();
          if (m_v_known && scenario != ScenarioChanges && kv_len[Draft] != 32'(e_v))
            fail($sformatf(
                 "draft valid length %0d after the commit, expected %0d", kv_len[Draft], e_v));
        end
      end else if (expect_commit_at == cycle) begin
        fail("the commit did not show in the cycle after it landed");
      end
      if (squash_req[Target]) fail("squash request for the target");
      if (squash_event != squash_req[Draft]) fail("squash event differs from the request");
      if (squash_req[Draft]) begin
        m_squashes++;
        stat_squashes++;
        if (!(squash_allowed && cycle == squash_expected_at)) fail("unexpected squash request");
      end else if (squash_expected_at == cycle && scenario != ScenarioChanges) begin
        fail("no squash request for a draft step drafted from a rejected token");
      end
      check_parks();
      check_run_done();
      check_park_reads();

      // Pulses end
      end_pulses();

      // The scheduler takes a squash of a running step, or drops it when the END went out
      fault_now = '{0, 0};
      if (squash_req[Draft]) begin
        if (s_phase[Draft] != SchedIdle) begin
          sched_kill(Draft);
          epoch[Draft] <= epoch[Draft] + epoch_t'(1);
          d_timer[Draft] = $urandom_range(20, 3);
          d_fault[Draft] = fault_abort[Draft];
          d_retry[Draft] = $urandom_range(4, 0) != 0;
          if (fault_abort[Draft]) draft_abort_clamp();
        end else if (d_timer[Draft] == 0) begin
          stat_squash_dropped++;
        end
      end
      // A fault sent to meet a squash that was dropped aborts the idle draft on its own
      if (merge_at == cycle && d_timer[Draft] == 0) begin
        epoch[Draft] <= epoch[Draft] + epoch_t'(1);
        d_timer[Draft] = $urandom_range(20, 4);
        d_fault[Draft] = 1'b1;
        d_retry[Draft] = $urandom_range(4, 0) != 0;
        draft_abort_clamp();
      end

      // The commit of this cycle
      if (commit_at == cycle) begin
        commit_at = 0;
        model_commit();
        // A fault of the draft that meets the squash in the scheduler
        if (scenario == ScenarioFaults && squash_expected_at != 0 && $urandom_range(
                2, 0
            ) == 0) begin
          fault_abort[Draft] <= 1'b1;
          merge_at = cycle + 1;
          stat_squash_merged++;
          stat_faults++;
          m_abort[Draft] = 1'b1;
        end
      end

      // Faults, and the squash done that ends each abort
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        bit park_fault;
        park_fault = ctx == Draft && p_fault_at == cycle;
        if (d_timer[ctx] != 0) begin
          // The fault merges into a squash in progress, and waits a cycle for one that ends now
          if (park_fault && d_timer[ctx] > 1 && !d_fault[ctx]) begin
            merge_draft_fault();
            d_retry[ctx] = 1'b0;
          end else if (park_fault) begin
            p_fault_at++;
          end
          if (scenario == ScenarioFaults && ctx == Draft && !d_fault[ctx] && $urandom_range(
                  7, 0
              ) == 0 && d_timer[ctx] > 1) begin
            // A fault during the squash merges into it
            merge_draft_fault();
            stat_squash_merged++;
          end
          if (--d_timer[ctx] == 0) begin
            squash_done[ctx]   <= 1'b1;
            retry_allowed[ctx] <= d_fault[ctx] ? d_retry[ctx] : $urandom_range(1, 0);
            m_abort[ctx] = 1'b0;
            if (d_fault[ctx] && !d_retry[ctx]) begin
              m_parked[ctx] = 1'b1;
              expect_parked[ctx] = 4;
              stat_parks++;
              if (ctx == Draft && p_phase inside {PhaseFaulted, PhaseHeld, PhaseRace}) begin
                p_park_lt = m_lt;
                p_release_at = cycle + $urandom_range(12, 4);
                p_phase = p_phase == PhaseHeld ? PhaseParkedHeld : PhaseParked;
              end
            end else if (ctx == Draft && !d_fault[ctx] && !m_stopping) begin
              restart_from = cycle;
            end
          end
        end else if (m_active && !m_parked[ctx] && !m_abort[ctx] && ((fault_rate != 0 && (
            $urandom_range(
                fault_rate, 0
            ) == 0 || (ctx == Draft && fault_at_commit == cycle))) || park_fault)) begin
          fault_now[ctx] = 1'b1;
          fault_abort[ctx] <= 1'b1;
          epoch[ctx] <= epoch[ctx] + epoch_t'(1);
          if (cmd_valid && !cmd_ready && s_cmd_owner == ctx) cmd_valid <= 1'b0;
          model_abort(ctx);
          d_timer[ctx] = park_fault && p_case == ParkAbortRace ? 400 : $urandom_range(40, 4);
          d_fault[ctx] = 1'b1;
          d_retry[ctx] = park_fault ? 1'b0 : ctx == Target || $urandom_range(9, 0) != 0;
          stat_faults++;
        end
      end

      // Scheduler, one END a cycle, then beats and HANDOFF commands
      issue_end(1'b0, retired);
      if (retired == Target && s_phase[Draft] != SchedIdle) stat_draft_behind++;
      issue_beat(cycle, fault_now);
      issue_handoff(cmd_valid && !cmd_ready, fault_now);

      // History responses. The final answer of a commit write lands two cycles later.
      if (h_busy && --h_timer == 0) begin
        hist_rsp_valid <= 1'b1;
        hist_rsp <= h_rsp;
        h_busy = 1'b0;
        // The abort cleared the window's count, so its third failure since then comes back in the
        // cycle after this answer, and the abort's squash done is moved to that cycle
        if (!h_rsp.write && p_phase == PhaseRace && m_abort[Draft] && ++p_errors == 3)
          d_timer[Draft] = 1;
        if (!h_rsp.write && p_phase == PhaseFailing && ++p_errors == 3) begin
          p_phase = PhaseFaulted;
          h_expect_fault = 1'b1;
          h_expect_deadline = cycle + 6;
          h_expect = '{
              ctx: ctx_t'(Draft),
              epoch: epoch[Draft],
              cause: FaultAxiSlverr,
              addr: h_rsp.error_addr
          };
        end
        if (h_commit_part && pc_valid) begin
          pc_in_flight -= h_part_count;
          pc_written += h_part_count;
          if (pc_written == pc_count) begin
            commit_at = cycle + 2;
            if (scenario == ScenarioFaults && $urandom_range(5, 0) == 0)
              fault_at_commit = cycle + 1;
          end
        end
      end

      drive_ready();
      park_hold_port();

      // Host: program loads of the draft, and RUN_CFG changes while a draft step runs
      if (m_active) begin
        run_cycles++;
        if (run_cfg.mode == ModeParallel) parallel_seen = cycle;
        if (scenario == ScenarioWindowPark) park_host();
        // A new program only after the draft has caught up with the last one and drafted
        // Most loads complete a while after their start, and some at once
        if (scenario == ScenarioSwitch && !w_pending && w_load_at < 0 && m_prompt_done &&
            stat_verifies > w_verifies + 1 && $urandom_range(
                400, 0
            ) == 0) begin
          if ($urandom_range(3, 0) != 0) begin
            load_start <= 1'b1;
            w_load_at = cycle + $urandom_range(300, 20);
          end else begin
            w_load_at = cycle;
          end
        end
        if (w_load_at >= 0 && cycle >= w_load_at) begin
          load_done <= 1'b1;
          w_pending  = 1'b1;
          w_verifies = stat_verifies;
          w_load_at  = -1;
        end
        // The draft plans only while it is idle in a drafting mode, so RUN_CFG written while a
        // draft step runs, or in target-only mode, is the one its next plan reads
        if (scenario == ScenarioChanges && $urandom_range(
                40, 0
            ) == 0 && ((s_phase[Draft] == SchedBeats && !s_ignored[Draft]) ||
                       (run_cfg.mode == ModeTargetOnly && s_phase[Draft] == SchedIdle))) begin
          cfg_pending = 1'b1;
          cfg_mode = spec_mode_e'($urandom_range(5, 0) == 0 ? 0 : $urandom_range(2, 1));
          cfg_depth = 3'($urandom_range(7, 1));
        end
        if (run_cycles == RunCycleLimit) begin
          fail("run did not end");
          finished = 1'b1;
        end
      end else if (d_timer[0] == 0 && d_timer[1] == 0 && !h_busy && s_phase[Draft] == SchedIdle)
      begin
        idle_cycles++;
        if (idle_cycles == 30) begin
          idle_cycles = 0;
          if (run_index == runs) begin
            finished = 1'b1;
            $display("tb_fn_spec_parallel %s: %0d runs, %0d verifies, %0d commits, %0d continued",
                     scenario.name(), stat_runs, stat_verifies, stat_commits, stat_continued);
            $display(
                "tb_fn_spec_parallel: %0d squashes (%0d after rejecting d1, %0d dropped at END, %0d met a fault)",
                stat_squashes, stat_reject_first, stat_squash_dropped, stat_squash_merged);
            $display(
                "tb_fn_spec_parallel: %0d faults, %0d parks, %0d switches (%0d raced, %0d dropped by an abort), draft over 7 ahead %0d, behind %0d",
                stat_faults, stat_parks, stat_switches, stat_races, stat_dropped_switches,
                stat_draft_ahead, stat_draft_behind);
            $display("tb_fn_spec_parallel: relaunch after a squash offered in %0d to %0d cycles",
                     restart_best - 1, restart_worst - 1);
            if (stat_squashes != 0 && restart_best - 1 > 2)
              fail("no relaunch within 2 cycles of squash done");
            if (stat_verifies == 0 || stat_squashes == 0 || stat_continued == 0)
              fail("coverage: no verify, squash or kept chain");
            if (stat_reject_first == 0) fail("coverage: no squash after rejecting d1");
            if (scenario == ScenarioFaults && stat_squash_merged == 0)
              fail("coverage: no fault met a squash");
            if (scenario == ScenarioSwitch && stat_switches == 0)
              fail("coverage: no program switch");
            if (scenario == ScenarioWindowPark) begin
              $display(
                  "tb_fn_spec_parallel: %0d window faults, %0d parks after one, %0d parks with a window read waiting, %0d at a failed read, %0d switches after a park",
                  stat_window_faults, stat_window_parks, stat_waiting_parks, stat_race_parks,
                  stat_recovered_switches);
              if (park_race ? stat_race_parks == 0 :
                  stat_window_parks == 0 || stat_waiting_parks == 0)
                fail("coverage: no park of each case");
              if (stat_recovered_switches == 0) fail("coverage: no switch after a park");
            end
            finish_test("tb_fn_spec_parallel");
          end else begin
            start_run();
          end
        end
      end
    end
  end

endmodule
