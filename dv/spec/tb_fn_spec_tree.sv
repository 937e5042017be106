// Speculation controller in tree mode, against models of the scheduler, the tensor drain and the
// history client, with a model of the controller written from the tree rules
module tb_fn_spec_tree;

  import fn_pkg::*;
  import fn_regs_pkg::*;
  import spec_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 12_000_000;
  localparam int unsigned CommitWindow = 8;
  localparam int Nodes = MaxTreeNodes;
  localparam int MostPending = MaxTreeNodes - 1;
  `include "spec_tb_harness.svh"

  // Scenarios
  typedef enum {
    ScenarioShapes,
    ScenarioChanges,
    ScenarioPark,
    ScenarioSwitch,
    ScenarioFaults,
    ScenarioWithdraw,
    ScenarioIdleArm
  } scenario_e;

  typedef enum {
    ShapeChain,
    ShapeWide,
    ShapeDeep,
    ShapeSideParents,
    ShapeRandom
  } shape_kind_e;

  scenario_e scenario;
  string scenario_name;
  int parked_cycles;
  bit from_parallel;
  int stop_deadline;
  bit run_must_end;
  int run_tokens;
  int hist_error_percent;

  // The draft's ranks reach the tree through the argmax's rank port. The scheduler model's beats
  // place only the wanted token on top, below which the argmax ranks random logits, so the port
  // is driven from the draft model here. The argmax's own ranks are checked in its testbench.
  token_t [TokenLanes-1:0][TreeMaxChildren-1:0] tb_ranks;

  initial begin
    tb_ranks = '0;
    force dut.result_ranks = tb_ranks;
  end

  // Token oracles. The target's token depends on the position and the input token only, so the
  // stream is fixed by the prompt. The draft's four ranks hold the target's token at a rank drawn
  // from the hash, or not at all.
  int eos_rate;
  int rank_percent[TreeMaxChildren];

  function automatic token_t target_next(int unsigned position, token_t token);
    int unsigned h;
    h = mix(position, 32'(token), salt);
    if (eos_rate != 0 && (h >> 8) % eos_rate == 0) return run_cfg.eos_id;
    return token_t'(h % vocabulary);
  endfunction

  function automatic token_t draft_rank(int unsigned position, token_t token, int rank);
    int unsigned h;
    int true_rank, roll, slot;
    token_t truth;
    truth = target_next(position, token);
    h = mix(position, 32'(token), salt ^ 32'h5BD1_E995);
    roll = int'(h % 100);
    true_rank = TreeMaxChildren;
    for (int candidate = TreeMaxChildren - 1; candidate >= 0; candidate--) begin
      int below;
      below = 0;
      for (int other = 0; other <= candidate; other++) below += rank_percent[other];
      if (roll < below) true_rank = candidate;
    end
    if (rank == true_rank) return truth;
    slot = rank < true_rank ? rank : rank - 1;
    return token_t'((32'(truth) + 1 + slot + (h >> 20) % 3 * 4) % vocabulary);
  endfunction

  function automatic int lane_position(step_t step, int lane);
    return int'(step.region.base) + int'(step.region.lane_offset[lane]);
  endfunction

  function automatic token_t draft_result(step_t step, int lane);
    return draft_rank(lane_position(step, lane), step.token_ids[lane], 0);
  endfunction

  // Controller model
  typedef enum {
    KindPrompt,
    KindDecode,
    KindCatchUp,
    KindLevelZero,
    KindLevel,
    KindChain,
    KindSwitch
  } kind_e;

  typedef enum {
    TreeIdle,
    TreeDrafting,
    TreeVerify
  } tree_e;

  bit m_stopping;
  bit m_stop_written;
  int m_late_launches[NumCtx];
  bit m_prompt_done;
  int m_kv;
  int m_r;
  token_t m_pending[MostPending];
  token_t m_c;
  int m_gen;
  int m_v;
  bit m_v_known;
  int m_floor;
  bit m_step_active[NumCtx];
  step_t m_step[NumCtx];
  kind_e m_kind[NumCtx];
  int m_step_pending[NumCtx];
  bit m_step_stale[NumCtx];
  bit m_abort[NumCtx];
  bit m_parked[NumCtx];
  bit m_draft_trouble;
  bit m_switch_pending;

  // Draft chain of sequential mode
  bit m_round;
  int m_j;
  int m_k;
  token_t m_d[MaxDraftDepth];

  // Tree in progress, with the shape trimmed at its start
  tree_e m_tree;
  int t_parent[Nodes+1];
  int t_count;
  int t_root;
  int t_root_lane;
  int t_level;
  token_t t_token[Nodes+1];

  // Draft KV slots: the position and token each was written with, or unknown after an abort
  int m_slot_position[int];
  int m_slot_token[int];

  // Reads of the history since the draft's last launch, which tell a level-0 step from a draft
  // step of a chain
  bit read_seen;
  int read_index[$];

  // Pending commit and its outcome
  int pc_kv, pc_r, pc_root;
  int commit_model_at = -10;
  int commit_prev_top;
  token_t pc_pending[MostPending];
  bit pc_tree;
  int expect_commit;

  // Statistics
  int stat_runs, stat_launches, stat_trees, stat_levels, stat_verifies, stat_commits;
  int stat_off_chain, stat_pending_verifies, stat_trimmed, stat_faults, stat_parks;
  int stat_catch_up, stat_chain_verifies, stat_target_only_pending, stat_hist_errors;
  int stat_switches, stat_eos_stops, stat_limit_stops, stat_user_stops, stat_wraps;
  int stat_park_stops;
  int stat_changes_pending[4];
  int stat_lost_roots, stat_lost_above;
  bit chain_above_due;
  int stat_switch_held, stat_held_levels, stat_raced_roots;

  // Program armed while the draft is idle before START, taken by the draft's first launch
  bit idle_armed;
  bit run_draft_launched;
  bit run_idle_root;
  int stat_idle_roots, stat_idle_levels;

  // Park of the draft once a run, after a few verifies and with tokens pending
  int park_after;
  int run_verifies;
  bit run_parked;
  int stat_shapes[5];
  int stat_accepted;

  // Withdrawal of a level-0 step by the commit of a target-only step. The draft faults during
  // a tree, and the target plans a target-only step whose launch is held back. A program load
  // makes the history window read, and that read is held as well, so the level-0 read that the
  // draft plans once it recovers queues behind it. The target's step then runs, and the window
  // read is answered only once the commit waits for the port, so the commit write goes first and
  // withdraws the level-0 step before its read is issued. The next draft launch must be the
  // level-0 step of the new root, and the load completes after it.
  typedef enum {
    WithdrawIdle,
    WithdrawWindow,
    WithdrawRecover,
    WithdrawTarget,
    WithdrawCommit,
    WithdrawAfter,
    WithdrawDone
  } withdraw_e;

  localparam int HeldCycles = 1_000_000;

  withdraw_e w_phase;
  bit w_tried;
  int w_after;
  int w_timer;
  int w_release;
  bit w_hold_launch;
  bit w_window_held;
  int w_old_root, w_new_root;
  int stat_withdraw_tries, stat_withdraw_missed, stat_withdrawn_reads, stat_withdraw_restarts;

  function automatic int top_now();
    return m_kv + m_r;
  endfunction

  function automatic int limit_now();
    return m_prompt_done ? top_now() : prompt_len;
  endfunction

  function automatic bit draft_usable();
    return bank_valid[Draft] && !m_parked[Draft] && !m_abort[Draft];
  endfunction

  // Shape of the tree, written independently of the controller's derived tables
  function automatic int t_depth(int node);
    return node == 0 ? 0 : t_depth(t_parent[node]) + 1;
  endfunction

  function automatic bit t_has_children(int node);
    for (int child = 1; child <= t_count; child++) if (t_parent[child] == node) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit t_ancestor(int ancestor, int node);
    if (node == ancestor) return 1'b1;
    if (node == 0) return 1'b0;
    return t_ancestor(ancestor, t_parent[node]);
  endfunction

  function automatic int t_rank(int node);
    int rank;
    rank = 0;
    for (int other = 1; other < node; other++) if (t_parent[other] == t_parent[node]) rank++;
    return rank;
  endfunction

  function automatic int t_height();
    int height;
    height = 0;
    for (int node = 1; node <= t_count; node++) if (t_depth(node) > height) height = t_depth(node);
    return height;
  endfunction

  function automatic int t_main_end();
    int last;
    last = 0;
    while (last < t_count && t_parent[last+1] == last) last++;
    return last;
  endfunction

  // Nodes with children in the order of their draft slots after the root: by depth, then index
  function automatic void t_slot_order(ref int order[$]);
    order.delete();
    for (int depth = 1; depth <= Nodes; depth++)
    for (int node = 1; node <= t_count; node++)
    if (t_depth(node) == depth && t_has_children(node)) order.push_back(node);
  endfunction

  function automatic step_t expect_level(int level);
    step_t step;
    int order[$];
    int lanes[$];
    int first;
    t_slot_order(order);
    first = -1;
    foreach (order[index]) begin
      if (t_depth(order[index]) == level) begin
        if (first < 0) first = index;
        lanes.push_back(order[index]);
      end
    end
    step = '0;
    step.tokens = 4'(lanes.size());
    step.position = pos_t'(t_root + 1 + first);
    step.floor = pos_t'(m_floor);
    step.region.base = pos_t'(t_root);
    foreach (order[index]) step.region.slot_offset[index+1] = LaneOffsetW'(t_depth(order[index]));
    foreach (lanes[lane]) begin
      step.token_ids[lane] = t_token[lanes[lane]];
      step.region.lane_offset[lane] = LaneOffsetW'(level);
      step.region.visible[lane][0] = 1'b1;
      foreach (order[index])
      step.region.visible[lane][index+1] = t_ancestor(order[index], lanes[lane]);
    end
    return step;
  endfunction

  function automatic step_t expect_verify();
    step_t step;
    step = '0;
    step.position = pos_t'(m_kv);
    step.tokens = 4'(m_r + 1 + t_count);
    step.region.base = pos_t'(m_kv);
    for (int lane = 0; lane <= m_r; lane++) begin
      step.token_ids[lane] = lane < m_r ? m_pending[lane] : m_c;
      step.region.lane_offset[lane] = LaneOffsetW'(lane);
      step.region.slot_offset[lane] = LaneOffsetW'(lane);
      for (int slot = 0; slot <= lane; slot++) step.region.visible[lane][slot] = 1'b1;
    end
    for (int node = 1; node <= t_count; node++) begin
      int lane;
      lane = m_r + node;
      step.token_ids[lane] = t_token[node];
      step.region.lane_offset[lane] = LaneOffsetW'(m_r + t_depth(node));
      step.region.slot_offset[lane] = LaneOffsetW'(m_r + t_depth(node));
      for (int slot = 0; slot <= m_r; slot++) step.region.visible[lane][slot] = 1'b1;
      for (int other = 1; other <= t_count; other++)
      step.region.visible[lane][m_r+other] = t_ancestor(other, node);
    end
    return step;
  endfunction

  // Shapes the host writes
  function automatic tree_shape_t make_shape(shape_kind_e kind);
    tree_shape_t shape;
    int parent[Nodes+1];
    int count;
    shape = '0;
    case (kind)
      ShapeChain: begin
        count = $urandom_range(Nodes, 1);
        for (int node = 1; node <= count; node++) parent[node] = node - 1;
      end
      ShapeWide: begin
        count = $urandom_range(Nodes, 4);
        for (int node = 1; node <= 4; node++) parent[node] = 0;
        for (int node = 5; node <= count; node++) parent[node] = $urandom_range(4, 1);
      end
      ShapeDeep: begin
        count = 0;
        while (count < Nodes) begin
          count++;
          parent[count] = count - 1;
          if (count < Nodes && $urandom_range(1, 0)) begin
            count++;
            parent[count] = count - 2;
          end
          if ($urandom_range(5, 0) == 0) break;
        end
        parent[1] = 0;
      end
      ShapeSideParents: begin
        count = Nodes;
        parent[1] = 0;
        parent[2] = 0;
        parent[3] = 1;
        parent[4] = 2;
        parent[5] = 2;
        parent[6] = 4;
        parent[7] = $urandom_range(1, 0) ? 5 : 3;
      end
      default: begin
        count = $urandom_range(Nodes, 1);
        parent[1] = 0;
        for (int node = 2; node <= count; node++) begin
          int children;
          do begin
            parent[node] = $urandom_range(node - 1, 0);
            children = 0;
            for (int other = 1; other < node; other++)
            if (parent[other] == parent[node]) children++;
          end while (children >= TreeMaxChildren);
        end
      end
    endcase
    shape.nodes = 3'(count);
    for (int node = 1; node <= count; node++) shape.parent[node] = 3'(parent[node]);
    stat_shapes[kind]++;
    return shape;
  endfunction

  function automatic void new_shape();
    run_cfg.tree_shape = make_shape(shape_kind_e'($urandom_range(4, 0)));
  endfunction

  // Checks of the draft's KV slots that a step attends to
  function automatic void check_slot(string what, int slot, int position, token_t token);
    if (!m_slot_position.exists(slot)) begin
      if (slot >= seed_length(Draft))
        fail($sformatf("%s attends to slot %0d, never written", what, slot));
    end else if (m_slot_position[slot] != position || m_slot_token[slot] != int'(token)) begin
      fail($sformatf(
           "%s attends to slot %0d written at position %0d with token %0d, expected %0d and %0d",
           what,
           slot,
           m_slot_position[slot],
           m_slot_token[slot],
           position,
           token
           ));
    end
  endfunction

  function automatic void check_committed_slots(string what, step_t step, int below);
    int first;
    first = int'(step.floor);
    if (below - first > 64) first = below - 64;
    for (int slot = first; slot < below && slot <= top_now(); slot++)
    check_slot(what, slot, slot, stream_at(slot));
  endfunction

  function automatic void check_stream(string what, step_t step, int first, int count);
    for (int lane = 0; lane < count; lane++) begin
      if (step.token_ids[lane] != stream_at(first + lane))
        fail($sformatf(
             "%s: lane %0d token %0d, history entry %0d holds %0d",
             what,
             lane,
             step.token_ids[lane],
             first + lane,
             stream_at(
                 first + lane
             )
             ));
    end
  endfunction

  // Every target step leads with the pending tokens and c
  function automatic void check_target_lead(step_t step);
    if (int'(step.position) != m_kv)
      fail($sformatf("target step at %0d, KV length %0d", step.position, m_kv));
    if (int'(step.tokens) < m_r + 1)
      fail($sformatf("target step of %0d lanes with %0d pending", step.tokens, m_r));
    for (int lane = 0; lane < m_r; lane++) begin
      if (step.token_ids[lane] != m_pending[lane])
        fail($sformatf(
             "target lane %0d carries %0d, pending token %0d",
             lane,
             step.token_ids[lane],
             m_pending[lane]
             ));
    end
    if (step.token_ids[m_r] != m_c)
      fail($sformatf("target lane %0d carries %0d, c is %0d", m_r, step.token_ids[m_r], m_c));
  endfunction

  function automatic void model_launch(int ctx, step_t step);
    stat_launches++;
    m_step_pending[ctx] = m_r;
    m_step_stale[ctx]   = 1'b0;
    if (!m_active) fail("launch outside a run");
    if (m_abort[ctx] || m_parked[ctx])
      fail($sformatf("launch of ctx %0d while aborting or parked", ctx));
    if (m_step_active[ctx]) fail($sformatf("second launch of ctx %0d", ctx));
    if (m_stopping) begin
      if (m_stop_written && m_late_launches[ctx] > 0) m_late_launches[ctx]--;
      else fail($sformatf("launch of ctx %0d after the run stopped", ctx));
    end

    if (ctx == Target) begin
      if (!m_prompt_done) begin
        int expected;
        m_kind[ctx] = KindPrompt;
        expected = prompt_len - m_kv < 8 ? prompt_len - m_kv : 8;
        if (int'(step.position) != m_kv || int'(step.tokens) != expected)
          fail($sformatf("prompt step of %0d at %0d", step.tokens, step.position));
        check_stream("prompt step", step, m_kv, int'(step.tokens));
      end else begin
        m_kind[ctx] = KindDecode;
        check_target_lead(step);
        if (m_tree == TreeVerify) begin
          step_t expected;
          expected = expect_verify();
          stat_verifies++;
          run_verifies++;
          if (m_r != 0) stat_pending_verifies++;
          if (step != expected) fail($sformatf("tree verify %p, expected %p", step, expected));
        end else begin
          if (step.region != chain_region(step.position))
            fail("chain target step with a tree region");
          if (int'(step.tokens) > m_r + 1) begin
            stat_chain_verifies++;
            if (run_cfg.mode == ModeTree || run_cfg.mode == ModeTargetOnly)
              fail($sformatf("chain verify in mode %0d", run_cfg.mode));
            if (int'(step.tokens) - m_r - 1 > MaxDraftDepth - m_r)
              fail("chain verify carries more drafts than 7 - r");
            if (run_cfg.mode == ModeSequential) begin
              if (!m_round || m_j != m_k || int'(step.tokens) != m_r + 1 + m_k)
                fail($sformatf(
                     "verify of %0d lanes with %0d of %0d drafts, %0d pending",
                     step.tokens,
                     m_j,
                     m_k,
                     m_r
                     ));
              for (int draft = 0; draft < m_k; draft++)
              if (step.token_ids[m_r+1+draft] != m_d[draft])
                fail($sformatf("verify draft %0d differs from the chain", draft));
            end
          end else begin
            if (m_r != 0) stat_target_only_pending++;
            if (run_cfg.mode != ModeTargetOnly && draft_usable() && !m_draft_trouble &&
                !m_switch_pending)
              fail("target-only step with a healthy draft");
          end
        end
      end
    end else if (cycle == commit_model_at + 1 && !m_switch_pending &&
                 int'(step.position) + int'(step.tokens) > commit_prev_top) begin
      // Launched in the cycle the commit landed, from the old root or chain, so the commit
      // marks it stale and only its KV writes count
      m_kind[ctx] = KindChain;
      m_step_stale[ctx] = 1'b1;
      read_seen = 1'b0;
      read_index.delete();
    end else begin
      bit level_zero;
      if (run_cfg.mode == ModeTargetOnly && m_tree == TreeIdle)
        fail("draft launch in target-only mode");
      level_zero = read_seen && m_prompt_done && int'(step.position) + int'(step.tokens) - 1 ==
          top_now();
      if (level_zero) begin
        level_zero = 1'b0;
        foreach (read_index[read])
        if (read_index[read] == (int'(step.position) & ring_mask())) level_zero = 1'b1;
      end
      read_seen = 1'b0;
      read_index.delete();
      // The level steps of a tree from level 1 on keep the tree's program, so they are held, and
      // every other draft step is not. The level-0 step starts the tree and takes a program that
      // waits for the draft's next launch, such as one armed while the draft was idle. A switch
      // that completes after it waits for the tree's verify to commit.
      if (bank_hold[Draft] != (m_tree == TreeDrafting))
        fail($sformatf(
             "draft launch with the bank hold %0b, tree %s, level-0 step %0b",
             bank_hold[Draft],
             m_tree.name(),
             level_zero
             ));
      if (scenario == ScenarioIdleArm) begin
        if (!run_draft_launched && level_zero) begin
          run_idle_root = 1'b1;
          stat_idle_roots++;
        end
        if (run_idle_root && m_tree == TreeDrafting) stat_idle_levels++;
      end
      run_draft_launched = 1'b1;
      if (m_switch_pending && m_tree == TreeDrafting) stat_held_levels++;
      if (m_switch_pending && m_tree == TreeVerify) fail("draft launch during a tree verify");
      if (m_switch_pending && level_zero && m_tree == TreeIdle) begin
        // A load that completed while the level-0 read was out is taken by the level-0 launch,
        // which runs the new program with the old floor. The step is stale, no tree starts, and
        // the floor moves to F once the draft is idle.
        int window, floor;
        window = (1 << cap_log2) - 16;
        floor = m_kv > window ? m_kv - window : 0;
        m_kind[ctx] = KindSwitch;
        m_step_stale[ctx] = 1'b1;
        m_switch_pending = 1'b0;
        stat_switches++;
        stat_raced_roots++;
        if (int'(kv_len[Draft]) > top_now())
          fail($sformatf(
               "draft valid length %0d above the root %0d at a level-0 launch",
               kv_len[Draft],
               top_now()
               ));
        if (int'(step.floor) != m_floor)
          fail($sformatf("level-0 step with floor %0d, expected %0d", step.floor, m_floor));
        check_stream("level-0 step", step, int'(step.position), int'(step.tokens));
        m_floor = floor;
        m_v = floor;
        m_v_known = 1'b1;
      end else if (m_switch_pending && !level_zero && m_tree == TreeIdle) begin
        // A switch takes a launch of its own from the new floor
        int window, floor;
        window = (1 << cap_log2) - 16;
        floor = m_kv > window ? m_kv - window : 0;
        m_kind[ctx] = KindSwitch;
        m_switch_pending = 1'b0;
        stat_switches++;
        if (int'(step.position) != floor || int'(step.floor) != floor)
          fail($sformatf(
               "switch launch at %0d with floor %0d, expected %0d", step.position, step.floor, floor
               ));
        check_stream("switch catch-up", step, floor, int'(step.tokens));
        m_floor = floor;
        m_v = floor;
        m_v_known = 1'b1;
      end else if (level_zero) begin
        m_kind[ctx] = KindLevelZero;
        chain_above_due = 1'b0;
        if (int'(kv_len[Draft]) > top_now())
          fail($sformatf(
               "draft valid length %0d above the root %0d at a level-0 launch",
               kv_len[Draft],
               top_now()
               ));
        stat_trees++;
        if (run_cfg.mode != ModeTree) fail("level-0 step outside tree mode");
        if (m_tree != TreeIdle) fail("level-0 step inside a tree");
        if (m_v_known && int'(step.position) != (m_v < top_now() ? m_v : top_now()))
          fail($sformatf(
               "level-0 step at %0d, valid length %0d, root %0d", step.position, m_v, top_now()));
        if (step.region != chain_region(step.position)) fail("level-0 step without a chain region");
        check_stream("level-0 step", step, int'(step.position), int'(step.tokens));
        check_committed_slots("level-0 step", step, int'(step.position));

        // The tree starts with the shape of this moment, trimmed to 7 - r nodes
        t_count = int'(run_cfg.tree_shape.nodes);
        if (t_count == 0) t_count = 1;
        if (t_count > MaxTreeNodes - m_r) begin
          t_count = MaxTreeNodes - m_r;
          stat_trimmed++;
        end
        for (int node = 1; node <= Nodes; node++)
        t_parent[node] = int'(run_cfg.tree_shape.parent[node]);
        t_root = top_now();
        t_root_lane = int'(step.tokens) - 1;
        t_level = 0;
        m_tree = TreeDrafting;
        m_round = 1'b0;
        from_parallel = 1'b0;
      end else if (m_tree == TreeDrafting) begin
        step_t expected;
        m_kind[ctx] = KindLevel;
        stat_levels++;
        expected = expect_level(t_level);
        if (step != expected)
          fail($sformatf("level %0d step %p, expected %p", t_level, step, expected));
        check_committed_slots("level step", step, t_root);
        for (int lane = 0; lane < int'(step.tokens); lane++) begin
          for (int slot = 0; slot < TokenLanes; slot++) begin
            if (step.region.visible[lane][slot] && t_root + slot < int'(step.position))
              check_slot("level step", t_root + slot, t_root + int'(step.region.slot_offset[slot]),
                         slot == 0 ? m_c : level_token_at(slot));
          end
        end
      end else if (int'(step.position) < limit_now() &&
                   int'(step.position) + int'(step.tokens) <= limit_now()) begin
        m_kind[ctx] = KindCatchUp;
        stat_catch_up++;
        if (m_v_known && int'(step.position) != m_v)
          fail($sformatf("catch-up at %0d, valid length %0d", step.position, m_v));
        check_stream("catch-up step", step, m_v, int'(step.tokens));
        check_committed_slots("catch-up step", step, int'(step.position));
        if (run_cfg.mode == ModeTree && m_prompt_done && top_now() - m_v < TokenLanes)
          fail("catch-up step where a level-0 step fits");
      end else begin
        m_kind[ctx] = KindChain;
        if (run_cfg.mode == ModeTree && !from_parallel)
          fail($sformatf(
               "chain draft step in tree mode: %0d lanes at %0d, top %0d, valid length %0d, tree %s",
               step.tokens,
               step.position,
               top_now(),
               m_v,
               m_tree.name()
               ));
        if (step.tokens != 4'd1) fail("chain draft step of more than one token");
        if (run_cfg.mode == ModeSequential && m_v_known) begin
          if (!m_round) begin
            m_round = 1'b1;
            m_k = run_cfg.depth == 0 ? 1 : int'(run_cfg.depth);
            if (m_k > MaxDraftDepth - m_r) m_k = MaxDraftDepth - m_r;
            m_j = 0;
          end
          if (int'(step.position) != top_now() + m_j)
            fail($sformatf("chain draft at %0d, expected %0d", step.position, top_now() + m_j));
          if (step.token_ids[0] != (m_j == 0 ? m_c : m_d[m_j-1]))
            fail("chain draft input is not the last draft");
        end
        // A parallel step may be launched just before a commit that rejects its chain, and is
        // then squashed, so only sequential steps are checked here
        if (run_cfg.mode == ModeSequential)
          check_committed_slots("chain draft step", step, int'(step.position));
      end

      for (int lane = 0; lane < TokenLanes; lane++) begin
        for (int rank = 0; rank < TreeMaxChildren; rank++) begin
          tb_ranks[lane][rank] = lane < int'(step.tokens) ?
              draft_rank(lane_position(step, lane), step.token_ids[lane], rank) : '0;
        end
      end
      if (w_phase == WithdrawAfter) check_after_withdraw(step);
    end
    m_step_active[ctx] = 1'b1;
    m_step[ctx] = step;
  endfunction

  // Token at a draft slot of the tree above the root
  function automatic token_t level_token_at(int slot);
    int order[$];
    t_slot_order(order);
    return slot <= order.size() ? t_token[order[slot-1]] : '0;
  endfunction

  function automatic void model_retire(int ctx);
    step_t step;
    step = m_step[ctx];
    m_step_active[ctx] = 1'b0;
    if (ctx == Draft) begin
      for (int lane = 0; lane < int'(step.tokens); lane++) begin
        m_slot_position[int'(step.position)+lane] = lane_position(step, lane);
        m_slot_token[int'(step.position)+lane] = int'(step.token_ids[lane]);
      end
      if (m_step_stale[ctx]) return;
      case (m_kind[ctx])
        KindCatchUp, KindSwitch: begin
          m_v = step.position + step.tokens;
          m_v_known = run_cfg.mode != ModeParallel;
        end
        KindLevelZero, KindLevel: begin
          int level;
          level = m_kind[ctx] == KindLevelZero ? 0 : t_level;
          if (m_kind[ctx] == KindLevelZero) begin
            m_v = t_root + 1;
            m_v_known = 1'b1;
          end
          if (m_tree == TreeDrafting) begin
            for (int node = 1; node <= t_count; node++) begin
              if (t_depth(node) == level + 1) begin
                int lane;
                if (level == 0) begin
                  lane = t_root_lane;
                end else begin
                  lane = 0;
                  while (lane < int'(step.tokens) && !(t_depth(
                      t_parent[node]
                  ) == level && expect_level_lane(
                      level, lane
                  ) == t_parent[node]))
                  lane++;
                end
                t_token[node] =
                    draft_rank(lane_position(step, lane), step.token_ids[lane], t_rank(node));
              end
            end
            if (level + 1 == t_height()) m_tree = TreeVerify;
            else t_level = level + 1;
          end
        end
        default: begin
          if (run_cfg.mode == ModeSequential && m_round && m_j < MaxDraftDepth) begin
            m_d[m_j] = draft_result(step, 0);
            m_j++;
          end
          if (m_v_known) m_v = step.position + 1;
        end
      endcase
      return;
    end

    if (m_kind[ctx] == KindPrompt && int'(step.position) + int'(step.tokens) < prompt_len) begin
      m_kv = step.position + step.tokens;
      return;
    end
    plan_commit(step);
  endfunction

  function automatic int expect_level_lane(int level, int lane);
    int order[$];
    int lanes[$];
    t_slot_order(order);
    foreach (order[index]) if (t_depth(order[index]) == level) lanes.push_back(order[index]);
    return lane < lanes.size() ? lanes[lane] : -1;
  endfunction

  // Commit of a retired target step, sized as the tree rules say
  function automatic void plan_commit(step_t step);
    token_t results[TokenLanes];
    token_t candidates[TokenLanes];
    int path[$];
    int pending, root, offered, main, room, count, first_eos, kept;
    bit tree;
    for (int lane = 0; lane < int'(step.tokens); lane++)
    results[lane] = target_next(lane_position(step, lane), step.token_ids[lane]);
    pending = m_step_pending[Target];
    tree = 1'b0;
    pc_accepted = 0;
    pc_depth = 0;
    if (m_kind[Target] == KindPrompt) begin
      root = step.position + step.tokens - 1;
      candidates[0] = results[step.tokens-1];
      offered = 1;
      main = 0;
    end else begin
      root = step.position + pending;
      tree = m_tree == TreeVerify;
      if (tree) begin
        int at;
        bit moved;
        at = 0;
        do begin
          moved = 1'b0;
          for (int child = 1; child <= t_count; child++) begin
            if (!moved && t_parent[child] == at && step.token_ids[pending+child] ==
                results[pending+at]) begin
              path.push_back(child);
              at = child;
              moved = 1'b1;
            end
          end
        end while (moved);
        main = 0;
        while (main < path.size() && path[main] == main + 1 && main + 1 <= t_main_end()) main++;
        pc_depth = t_count;
        if (main < path.size()) stat_off_chain++;
      end else begin
        pc_depth = int'(step.tokens) - pending - 1;
        while (path.size() < pc_depth && step.token_ids[pending+path.size()+1] ==
               results[pending+path.size()])
        path.push_back(path.size() + 1);
        main = path.size();
      end
      pc_accepted   = path.size();
      candidates[0] = results[pending];
      foreach (path[index]) candidates[index+1] = results[pending+path[index]];
      offered = path.size() + 1;
    end

    if (run_cfg.max_tokens == 0) room = 8;
    else if (longint'(run_cfg.max_tokens) <= longint'(m_gen)) room = 0;
    else room = run_cfg.max_tokens - m_gen < 8 ? run_cfg.max_tokens - m_gen : 8;
    first_eos = TokenLanes + 1;
    for (int lane = offered - 1; lane >= 0; lane--)
    if (run_cfg.eos_enable && candidates[lane] == run_cfg.eos_id) first_eos = lane + 1;
    count = offered;
    if (room < count) count = room;
    if (first_eos < count) count = first_eos;
    for (int lane = 0; lane < count; lane++) begin
      if (candidates[lane] != stream_at(root + 1 + lane))
        fail($sformatf(
             "model: candidate %0d is %0d, the token stream has %0d",
             lane,
             candidates[lane],
             stream_at(
                 root + 1 + lane
             )
             ));
    end
    if (count == 0) begin
      m_stopping = 1'b1;
      stat_limit_stops++;
      return;
    end
    kept = main < count - 1 ? main : count - 1;
    pc_valid = 1'b1;
    pc_entry = root + 1;
    pc_count = count;
    pc_written = 0;
    pc_in_flight = 0;
    pc_root = root;
    pc_kv = root + 1 + kept;
    pc_r = count - 1 - kept;
    for (int slot = 0; slot < pc_r; slot++) pc_pending[slot] = candidates[kept+slot];
    pc_gen = m_gen + count;
    pc_c = candidates[count-1];
    pc_tree = tree;
    pc_stop = (run_cfg.max_tokens != 0 && pc_gen >= int'(run_cfg.max_tokens)) ||
        (run_cfg.eos_enable && first_eos <= count);
  endfunction

  function automatic void model_commit();
    commit_model_at = cycle;
    commit_prev_top = top_now();
    m_kv = pc_kv;
    m_r = pc_r;
    for (int slot = 0; slot < pc_r; slot++) m_pending[slot] = pc_pending[slot];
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
    if (pc_tree || m_tree == TreeDrafting) m_tree = TreeIdle;
    if (m_v_known && m_v > top_now()) m_v = top_now();
    m_j = 0;
    m_round = 1'b0;
    if (m_step_active[Draft] && (m_kind[Draft] == KindChain && run_cfg.mode != ModeParallel ||
        m_kind[Draft] == KindLevelZero || m_kind[Draft] == KindLevel))
      m_step_stale[Draft] = 1'b1;
    if (run_cfg.mode == ModeParallel) m_v_known = 1'b0;
    pc_valid = 1'b0;
    stat_commits++;
    stat_accepted += pc_accepted;
    expect_commit = CommitWindow;
    e_lt = m_kv;
    e_gen = m_gen;
    e_accepted = pc_depth != 0 ? pc_accepted : 0;
    e_rejected = pc_depth != 0 ? pc_depth - pc_accepted : 0;
    if (w_phase == WithdrawCommit) begin
      w_old_root = commit_prev_top;
      w_new_root = top_now();
      w_phase = WithdrawAfter;
      w_timer = 0;
    end
  endfunction

  function automatic void model_abort(int ctx);
    if (m_step_active[ctx] && ctx == Draft) begin
      for (int lane = 0; lane < int'(m_step[ctx].tokens); lane++) begin
        m_slot_position[int'(m_step[ctx].position)+lane] = -1;
        m_slot_token[int'(m_step[ctx].position)+lane] = -1;
      end
    end
    m_abort[ctx] = 1'b1;
    m_step_active[ctx] = 1'b0;
    if (ctx == Draft) begin
      if (m_tree == TreeDrafting) m_tree = TreeIdle;
      m_j = 0;
      m_round = 1'b0;
      if (m_v > limit_now()) m_v = limit_now();
      m_draft_trouble = 1'b1;
    end
  endfunction

  // History client model
  int h_last_end;

  function automatic void hist_accept(hist_req_t request);
    int offset, index, count;
    offset = request.addr < run_cfg.hist_base ? -1 : int'(request.addr - run_cfg.hist_base);
    index  = offset >>> 2;
    count  = int'(request.count);
    if (h_busy) fail("second history request while one is outstanding");
    if (offset % 4 != 0 || offset < 0 || index > ring_mask())
      fail($sformatf("history address %0h outside the ring", request.addr));
    if (count < 1 || count > 8) fail($sformatf("history request of %0d entries", count));
    if (index == 0 && h_last_end == ring_mask() + 1) stat_wraps++;
    h_last_end = index + count;
    h_busy = 1'b1;
    h_timer = $urandom_range(20, 1);
    if (w_phase == WithdrawWindow && !request.write && !w_window_held) begin
      h_timer = HeldCycles;
      w_window_held = 1'b1;
    end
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
        take_commit_write(request, first, count);
        if (!h_rsp.error)
          for (int lane = 0; lane < count; lane++)
          memory[(index+lane)&ring_mask()] = request.data[lane];
      end
    end else begin
      if (m_prompt_done) begin
        read_seen = 1'b1;
        read_index.push_back(index);
        host_at_root_read(index, count);
        lose_root_read(index, count);
      end
      for (int lane = 0; lane < 8; lane++)
      h_rsp.data[lane] = lane < count ? memory[(index+lane)&ring_mask()] : $urandom;
    end
    if (h_rsp.error) stat_hist_errors++;
  endfunction

  bit commit_due = 1'b0;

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

  // Host actions at the launch of a tree verify: a new shape, a mode change or a program load
  int change_step;
  bit load_busy;
  int load_timer;
  bit load_start_due;
  spec_mode_e change_from;
  bit change_watch;

  function automatic void host_at_verify();
    case (scenario)
      ScenarioChanges: begin
        // Tree, then another mode, then tree again, so each exit leaves with pending tokens
        // about as often as the shapes allow
        if ($urandom_range(2, 0) == 0) begin
          spec_mode_e next;
          case (change_step % 3)
            0: next = ModeTargetOnly;
            1: next = ModeSequential;
            default: next = ModeParallel;
          endcase
          run_cfg.mode  = next;
          run_cfg.depth = next == ModeSequential ? 3'd7 : 3'($urandom_range(7, 1));
          change_from   = next;
          change_watch  = 1'b1;
          change_step++;
        end
      end
      ScenarioSwitch: begin
        if (!load_busy && $urandom_range(2, 0) == 0) begin
          load_start_due = 1'b1;
          load_busy = 1'b1;
          load_timer = $urandom_range(8, 2);
        end
      end
      default: ;
    endcase
    if ($urandom_range(1, 0) == 0) new_shape();
  endfunction

  // A program load that completes while a level step with more levels after it runs, so the
  // tree is still drafting when the load lands
  function automatic void host_at_level();
    if (scenario != ScenarioSwitch || load_busy || m_tree != TreeDrafting) return;
    if (m_kind[Draft] != KindLevelZero && m_kind[Draft] != KindLevel) return;
    if ((m_kind[Draft] == KindLevelZero ? 0 : t_level) + 1 >= t_height()) return;
    if ($urandom_range(3, 0) != 0) return;
    load_start_due = 1'b1;
    load_busy = 1'b1;
    load_timer = $urandom_range(6, 2);
  endfunction

  // A program load that completes while the history read of a level-0 step is out, after the
  // tree has started and before its level-0 step launches. Only a level-0 read ends at the root.
  function automatic void host_at_root_read(int index, int count);
    if (scenario != ScenarioSwitch || load_busy || m_switch_pending || m_tree != TreeIdle) return;
    if (run_cfg.mode != ModeTree || ((index + count - 1) & ring_mask()) != (top_now() & ring_mask()))
      return;
    if ($urandom_range(2, 0) != 0) return;
    load_start_due = 1'b1;
    load_busy = 1'b1;
    load_timer = 2;
  endfunction

  // Tree mode in the middle of a sequential round, so the draft has drafted above c when the
  // tree starts and its level-0 step carries the root alone
  function automatic void host_in_round();
    if (scenario != ScenarioChanges || run_cfg.mode != ModeSequential) return;
    if (m_kind[Draft] != KindChain) return;
    if ($urandom_range(3, 0) != 0) return;
    run_cfg.mode = ModeTree;
    new_shape();
    chain_above_due = 1'b1;
  endfunction

  // A failed history read of a level-0 step that carries the root alone, with the mode changed
  // to sequential or adaptive parallel mode while it is out. The tree is lost before its level-0
  // step launches, and the next plan follows the new mode. Such a step starts above the chain of
  // a round that tree mode cut short, or at a valid length equal to the root. The model follows a
  // sequential round only from a known valid length.
  function automatic void lose_root_read(int index, int count);
    if (scenario != ScenarioChanges || run_cfg.mode != ModeTree || m_tree != TreeIdle) return;
    if (count != 1 || index != (top_now() & ring_mask()) || $urandom_range(2, 0) != 0) return;
    // The tree drops the chain above c when its level-0 step is planned, and the valid length
    // with it, so a tree lost before that step launches leaves no draft above c
    if (int'(kv_len[Draft]) > top_now())
      fail($sformatf(
           "draft valid length %0d above the root %0d at a level-0 read", kv_len[Draft], top_now()
           ));
    h_rsp.error = 1'b1;
    void'(read_index.pop_back());
    read_seen = read_index.size() != 0;
    stat_lost_roots++;
    if (chain_above_due) stat_lost_above++;
    chain_above_due = 1'b0;
    run_cfg.mode = m_v_known && $urandom_range(1, 0) ? ModeSequential : ModeParallel;
    run_cfg.depth = run_cfg.mode == ModeSequential ? 3'd7 : 3'($urandom_range(7, 1));
    from_parallel = 1'b0;
    if (m_v_known && m_v > top_now()) m_v = top_now();
    m_round = 1'b0;
    m_j = 0;
  endfunction

  // Back to tree mode after a while in another mode
  function automatic void host_at_target(step_t step);
    if (scenario == ScenarioIdleArm && run_cfg.mode == ModeTargetOnly && m_gen >= 2) begin
      run_cfg.mode = ModeTree;
      return;
    end
    if (scenario != ScenarioChanges || run_cfg.mode == ModeTree) return;
    if ($urandom_range(2, 0) == 0) begin
      from_parallel = run_cfg.mode == ModeParallel;
      run_cfg.mode  = ModeTree;
      new_shape();
    end
  endfunction

  // Settings of a run
  function automatic void configure_run();
    run_cfg = '0;
    run_cfg.mode = ModeTree;
    run_cfg.depth = 3'($urandom_range(7, 1));
    run_cfg.tree_shape = make_shape(shape_kind_e'($urandom_range(4, 0)));
    vocabulary = $urandom_range(300, 12);
    salt = $urandom;
    case ($urandom_range(
        3, 0
    ))
      0: rank_percent = '{70, 15, 8, 4};
      1: rank_percent = '{30, 30, 20, 15};
      2: rank_percent = '{10, 40, 30, 15};
      default: rank_percent = '{95, 3, 1, 1};
    endcase
    eos_rate = $urandom_range(2, 0) == 0 ? $urandom_range(60, 8) : 0;
    run_cfg.eos_enable = $urandom_range(3, 0) != 0;
    run_cfg.eos_id = token_t'($urandom_range(vocabulary - 1, 0));
    run_cfg.max_tokens = $urandom_range(4, 0) == 0 ? 0 : $urandom_range(120, 1);
    prompt_len = $urandom_range(3, 0) == 0 ? $urandom_range(3, 1) : $urandom_range(40, 1);
    ring_log2 = $urandom_range(1, 0) ? 6 : $urandom_range(9, 6);
    run_cfg.hist_size_log2 = 5'(ring_log2);
    run_cfg.hist_base = {8'($urandom), 30'($urandom), 2'b00};
    run_cfg.prompt_len = prompt_len;
    kv_seed_len[Target] = $urandom_range(3, 0) == 0 ? $urandom_range(prompt_len + 3, 0) : 0;
    kv_seed_len[Draft] = $urandom_range(3, 0) == 0 ? $urandom_range(prompt_len + 3, 0) : 0;
    bank_valid = 2'b11;
    cap_log2 = 4'd6;
    if (run_cfg.max_tokens == 0 && eos_rate == 0) run_cfg.max_tokens = 150;
    if (scenario == ScenarioChanges) begin
      run_cfg.max_tokens = $urandom_range(250, 120);
      eos_rate = 0;
      rank_percent = '{25, 35, 25, 10};
    end
    if (scenario == ScenarioIdleArm) begin
      // Target-only for two tokens, then tree mode, so the draft's first launch is a level-0
      // step that fits behind a short prompt
      run_cfg.mode = ModeTargetOnly;
      run_cfg.max_tokens = $urandom_range(60, 20);
      eos_rate = 0;
      prompt_len = $urandom_range(4, 1);
      run_cfg.prompt_len = prompt_len;
      kv_seed_len[Target] = $urandom_range(1, 0) ? 0 : $urandom_range(prompt_len + 3, 0);
      kv_seed_len[Draft] = $urandom_range(1, 0) ? 0 : $urandom_range(prompt_len + 3, 0);
    end
    change_step = $urandom_range(2, 0);
    change_watch = 1'b0;
    load_busy = 1'b0;
    load_start_due = 1'b0;
    chain_above_due = 1'b0;
    w_phase = WithdrawIdle;
    w_tried = 1'b0;
    w_after = scenario == ScenarioWithdraw ? $urandom_range(6, 1) : 0;
    seed_history();
    set_deadline();
  endfunction

  // The stream is fixed by the prompt, so the tokens a run generates before MAX_TOKENS or the
  // first EOS are known at its start. The deadline allows each token of the run and of the prompt
  // 16 x (vocabulary + 64) cycles, twice the slowest rate seen in these runs. A run with neither
  // end condition within 4,000 tokens is stopped by STOP at a fixed deadline instead.
  function automatic void set_deadline();
    run_tokens   = 0;
    run_must_end = 1'b0;
    while (!run_must_end && run_tokens < 4000) begin
      run_tokens++;
      run_must_end = run_cfg.max_tokens != 0 && run_tokens == int'(run_cfg.max_tokens);
      if (run_cfg.eos_enable && stream_at(prompt_len - 1 + run_tokens) == run_cfg.eos_id)
        run_must_end = 1'b1;
    end
    stop_deadline = run_must_end ? 50000 + (run_tokens + prompt_len) * 16 * (vocabulary + 64)
        : 200000;
  endfunction

  function automatic void model_start();
    m_active = 1'b1;
    m_stopping = 1'b0;
    m_stop_written = 1'b0;
    m_late_launches = '{0, 0};
    m_kv = kv_seed_len[Target] < prompt_len ? kv_seed_len[Target] : prompt_len - 1;
    m_r = 0;
    m_gen = 0;
    m_prompt_done = 1'b0;
    m_v = seed_length(Draft);
    m_v_known = 1'b1;
    m_floor = 0;
    m_tree = TreeIdle;
    m_round = 1'b0;
    m_j = 0;
    m_parked = '{0, 0};
    m_draft_trouble = 1'b0;
    m_switch_pending = 1'b0;
    from_parallel = 1'b0;
    m_slot_position.delete();
    m_slot_token.delete();
    read_seen = 1'b0;
    run_cycles = 0;
    run_draft_launched = 1'b0;
    run_idle_root = 1'b0;
    stat_runs++;
  endfunction

  function automatic void check_run_end();
    if (!m_stopping) fail("run done without a stop condition");
    if (m_step_active[0] || m_step_active[1] || pc_valid) fail("run done with work in flight");
    if (committed != 32'(m_kv))
      fail($sformatf("COMMITTED %0d at the end, expected %0d", committed, m_kv));
    if (generated != 32'(m_gen))
      fail($sformatf("GENERATED %0d at the end, expected %0d", generated, m_gen));
    if (!m_stop_written && m_gen != run_tokens)
      fail($sformatf(
           "run ended after %0d tokens, MAX_TOKENS and the first EOS give %0d", m_gen, run_tokens));
    if (m_gen != 0) begin
      for (int entry = prompt_len; entry <= top_now(); entry++) begin
        if (entry >= top_now() - ring_mask() && token_t'(memory[entry&ring_mask()]) != stream_at(
                entry
            ))
          fail($sformatf("history entry %0d differs from the target-only stream", entry));
      end
    end
    m_active = 1'b0;
  endfunction

  // Faults
  int abort_timer[NumCtx];
  bit abort_retry[NumCtx];

  function automatic void sched_kill(int ctx);
    if (s_phase[ctx] == SchedBeats || s_phase[ctx] == SchedDelay) begin
      s_stale_beats[ctx] = $urandom_range(4, 0);
      s_stale_epoch[ctx] = epoch[ctx];
    end
    s_phase[ctx] = SchedIdle;
  endfunction

  // Squash of a draft step in flight after a parallel verify
  int squash_timer;

  // Withdrawal scenario
  task automatic host_withdraw(inout bit fault_draft);
    if (w_timer != 0 && --w_timer == 0) withdraw_give_up();

    case (w_phase)
      WithdrawIdle: begin
        if (m_active && !m_stopping && m_prompt_done && run_cfg.mode == ModeTree && !w_tried &&
            run_verifies >= w_after && m_tree == TreeDrafting && m_step_active[Draft] &&
            (m_kind[Draft] == KindLevelZero || m_kind[Draft] == KindLevel) &&
            !m_step_active[Target] && !pc_valid && !commit_due && expect_commit == 0 &&
            abort_timer[Target] == 0 && abort_timer[Draft] == 0 && squash_timer == 0 &&
            !load_busy && !m_switch_pending && (!run_must_end || m_gen + 2 < run_tokens)) begin
          fault_draft = 1'b1;
          fault_abort[Draft] <= 1'b1;
          epoch[Draft] <= epoch[Draft] + epoch_t'(1);
          if (cmd_valid && !cmd_ready && s_cmd_owner == Draft) cmd_valid <= 1'b0;
          sched_kill(Draft);
          model_abort(Draft);
          abort_timer[Draft] = HeldCycles;
          abort_retry[Draft] = 1'b1;
          stat_faults++;
          load_start_due = 1'b1;
          load_busy = 1'b1;
          load_timer = HeldCycles;
          w_hold_launch = 1'b1;
          w_window_held = 1'b0;
          w_tried = 1'b1;
          w_phase = WithdrawWindow;
          w_timer = 400;
          stat_withdraw_tries++;
        end
      end

      // Window read held and the target-only step offered: the draft recovers
      WithdrawWindow: begin
        if (w_window_held && launch_valid && launch.ctx == ctx_t'(Target)) begin
          abort_timer[Draft] = 1;
          w_phase = WithdrawRecover;
          w_timer = 100;
        end
      end

      // The draft has planned its level-0 read: the target's step may launch
      WithdrawRecover: begin
        if (!m_abort[Draft] && ctx_state[Draft] == CtxRunning) begin
          w_hold_launch = 1'b0;
          w_release = 0;
          w_phase = WithdrawTarget;
          w_timer = 4000;
        end
      end

      // The step retired and its commit waits for the port: the window read is answered
      WithdrawTarget: begin
        if (pc_valid && w_release == 0) w_release = 20;
        if (w_release != 0 && --w_release == 0) begin
          h_timer = 1;
          w_phase = WithdrawCommit;
          w_timer = 4000;
        end
      end

      WithdrawAfter: begin
        if (m_stopping) withdraw_give_up();
      end

      default: ;
    endcase
  endtask

  // The first draft launch after the commit
  function automatic void check_after_withdraw(step_t step);
    // With more than seven tokens behind the new root, catch-up steps of eight come first
    if (m_kind[Draft] == KindCatchUp && w_new_root - int'(step.position) >= TokenLanes) return;
    if (int'(step.position) + int'(step.tokens) - 1 == w_old_root)
      fail($sformatf(
           "the level-0 step of root %0d was launched after the commit withdrew it", w_old_root));
    else if (m_kind[Draft] != KindLevelZero || t_root != w_new_root)
      fail($sformatf(
           "first draft step after the withdrawal: %0d lanes at %0d, expected the level-0 step of root %0d",
           step.tokens,
           step.position,
           w_new_root
           ));
    else stat_withdraw_restarts++;
    w_phase = WithdrawDone;
    load_timer = $urandom_range(40, 1);
  endfunction

  // Everything held is let go, and the load completes
  function automatic void withdraw_give_up();
    if (w_phase != WithdrawAfter) stat_withdraw_missed++;
    if (m_abort[Draft] && abort_timer[Draft] > 1) abort_timer[Draft] = 1;
    if (h_busy && h_timer > 1) h_timer = 1;
    w_hold_launch = 1'b0;
    if (load_busy) load_timer = 1;
    w_phase = WithdrawDone;
    w_timer = 0;
  endfunction

  initial begin
    if (!$value$plusargs("runs=%d", runs)) runs = 12;
    if (!$value$plusargs("scenario=%s", scenario_name)) scenario_name = "shapes";
    case (scenario_name)
      "changes": scenario = ScenarioChanges;
      "park": scenario = ScenarioPark;
      "switch": scenario = ScenarioSwitch;
      "faults": scenario = ScenarioFaults;
      "withdraw": scenario = ScenarioWithdraw;
      "idle_arm": scenario = ScenarioIdleArm;
      default: scenario = ScenarioShapes;
    endcase
    fault_rate = scenario == ScenarioFaults ? 600 : 0;
    hist_error_percent = scenario == ScenarioFaults ? 4 : 0;
    drive_idle(6);
    m_active = 1'b0;
    m_abort = '{0, 0};
    m_parked = '{0, 0};
    m_step_active = '{0, 0};
    expect_commit = 0;
    abort_timer = '{0, 0};
    squash_timer = 0;
    stat_changes_pending = '{0, 0, 0, 0};
    stat_switch_held = 0;
    stat_held_levels = 0;
    stat_raced_roots = 0;
    stat_idle_roots = 0;
    stat_idle_levels = 0;
    idle_armed = 1'b0;
    stat_lost_roots = 0;
    stat_lost_above = 0;
    stat_park_stops = 0;
    stat_withdraw_tries = 0;
    stat_withdraw_missed = 0;
    stat_withdrawn_reads = 0;
    stat_withdraw_restarts = 0;
    w_phase = WithdrawIdle;
    w_hold_launch = 1'b0;
    stat_shapes = '{0, 0, 0, 0, 0};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_fn_spec_tree: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    if (rst_n && !finished) begin
      bit fault_now[NumCtx];
      int retired;

      if (cpl_valid) check_completion('{25, 25});

      if (launch_valid && launch_ready && !fault_abort[launch.ctx]) begin
        bit verify_tree;
        verify_tree = launch.ctx == ctx_t'(Target) && m_tree == TreeVerify;
        model_launch(int'(launch.ctx), launch.step);
        if (s_phase[launch.ctx] != SchedIdle)
          fail("launch while the scheduler still runs the context");
        sched_start(int'(launch.ctx), launch.step, 12);
        if (verify_tree) host_at_verify();
        else if (launch.ctx == ctx_t'(Draft)) begin
          host_at_level();
          host_in_round();
        end else if (launch.ctx == ctx_t'(Target) && m_prompt_done) host_at_target(launch.step);
      end

      take_handshakes();

      if (token_commit) begin
        if (expect_commit == 0) begin
          fail("token commit that the model did not expect");
        end else begin
          check_commit_outputs();
          expect_commit = 0;
          if (pc_tree && m_v_known && kv_len[Draft] != 32'(m_v))
            fail($sformatf(
                 "draft valid length %0d after the verify, expected %0d", kv_len[Draft], m_v));
          if (change_watch && m_r != 0) begin
            stat_changes_pending[change_from]++;
            change_watch = 1'b0;
          end else if (change_watch) begin
            change_watch = 1'b0;
          end
        end
      end else if (expect_commit != 0) begin
        if (--expect_commit == 0) fail("the commit did not show within the window");
      end
      if (!token_commit && (accepted != '0 || rejected != '0))
        fail("accepted or rejected outside a commit");

      check_parks();

      // Lost level-0 reads are steps of their own, so only the faults scenario can fail one step
      // three times in a row. No scenario here turns a read fault into an abort.
      if (hist_read_fault_valid && scenario != ScenarioFaults)
        fail($sformatf("history read fault %p", hist_read_fault));

      if (squash_req[Target]) fail("squash request for the target");
      if (squash_req[Draft] && run_cfg.mode != ModeParallel && scenario != ScenarioChanges)
        fail("squash request outside adaptive parallel mode");

      if (run_active != (m_active && !run_done) && !(m_active && run_cycles == 0))
        fail($sformatf("run active %0d, model %0d", run_active, m_active));
      if (run_done) begin
        if (!m_active) fail("run done outside a run");
        else check_run_end();
      end

      end_pulses();
      load_start <= load_start_due;
      load_start_due = 1'b0;

      // A squash stops the draft step in flight, or is dropped when its END went out
      if (squash_req[Draft] && s_phase[Draft] != SchedIdle && abort_timer[Draft] == 0) begin
        sched_kill(Draft);
        epoch[Draft] <= epoch[Draft] + epoch_t'(1);
        if (m_step_active[Draft]) begin
          for (int lane = 0; lane < int'(m_step[Draft].tokens); lane++)
          m_slot_position[int'(m_step[Draft].position)+lane] = -1;
        end
        m_step_active[Draft] = 1'b0;
        m_v_known = 1'b0;
        squash_timer = $urandom_range(20, 3);
      end
      if (squash_timer != 0 && --squash_timer == 0) begin
        squash_done[Draft]   <= 1'b1;
        retry_allowed[Draft] <= 1'b1;
      end

      // Program load of the draft. One that completes during a tree waits for its verify to
      // commit.
      if (load_busy && --load_timer == 0) begin
        load_done <= 1'b1;
        load_busy = 1'b0;
        m_switch_pending = 1'b1;
        if (m_tree == TreeDrafting) stat_switch_held++;
      end

      // Faults
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        bit due;
        fault_now[ctx] = 1'b0;
        due = m_active && !m_parked[ctx] && !m_abort[ctx] && squash_timer == 0 &&
            ((fault_rate != 0 && $urandom_range(fault_rate, 0) == 0 && s_phase[ctx] != SchedIdle) ||
            (scenario == ScenarioPark && ctx == Draft && !run_parked &&
             run_verifies >= park_after && m_r != 0));
        if (abort_timer[ctx] != 0) begin
          if (--abort_timer[ctx] == 0) begin
            squash_done[ctx]   <= 1'b1;
            retry_allowed[ctx] <= abort_retry[ctx];
            m_abort[ctx] = 1'b0;
            if (!abort_retry[ctx]) begin
              m_parked[ctx] = 1'b1;
              expect_parked[ctx] = 4;
              stat_parks++;
            end
          end
        end else if (due) begin
          fault_now[ctx] = 1'b1;
          fault_abort[ctx] <= 1'b1;
          epoch[ctx] <= epoch[ctx] + epoch_t'(1);
          if (cmd_valid && !cmd_ready && s_cmd_owner == ctx) cmd_valid <= 1'b0;
          sched_kill(ctx);
          model_abort(ctx);
          abort_timer[ctx] = $urandom_range(40, 4);
          abort_retry[ctx] = scenario == ScenarioPark ? ctx != Draft : $urandom_range(9, 0) != 0;
          if (scenario == ScenarioPark && ctx == Draft) run_parked = 1'b1;
          stat_faults++;
        end
      end
      if (scenario == ScenarioWithdraw) host_withdraw(fault_now[Draft]);

      issue_end(1'b0, retired);

      if (commit_due) begin
        commit_due = 1'b0;
        model_commit();
      end

      issue_beat($urandom_range(1, 0), fault_now);
      issue_handoff(cmd_valid && !cmd_ready, fault_now);

      if (h_busy) begin
        if (--h_timer == 0) begin
          hist_rsp_valid <= 1'b1;
          hist_rsp <= h_rsp;
          h_busy = 1'b0;
          hist_respond();
        end
      end

      drive_ready();
      if (w_hold_launch) launch_ready <= 1'b0;

      if (m_active) begin
        run_cycles++;
        if (m_parked[Target] && !m_stopping) parked_cycles++;
        else parked_cycles = 0;
        // STOP ends a run with the target parked, and one with neither MAX_TOKENS nor an EOS
        // that can come. Any other run must end by itself well before the deadline.
        if (parked_cycles == 200) begin
          stat_park_stops++;
          run_stop <= 1'b1;
          m_stopping = 1'b1;
          m_stop_written = 1'b1;
          m_late_launches = '{1, 1};
        end
        if (run_cycles == stop_deadline) begin
          if (m_stopping && !m_stop_written)
            fail($sformatf(
                 "run %0d reached its end condition and was still active after %0d cycles",
                 run_index,
                 run_cycles
                 ));
          else if (!m_stopping && run_must_end)
            fail($sformatf(
                 "run %0d did not end within its deadline of %0d cycles: last commit %0d cycles ago, COMMITTED %0d, GENERATED %0d of %0d, mode %s, tree %s, target %s, draft %s",
                 run_index,
                 run_cycles,
                 cycle - commit_model_at,
                 committed,
                 generated,
                 run_tokens,
                 run_cfg.mode.name(),
                 m_tree.name(),
                 ctx_state[Target].name(),
                 ctx_state[Draft].name()
                 ));
          else if (!m_stopping) stat_user_stops++;
          run_stop <= 1'b1;
          m_stopping = 1'b1;
          m_stop_written = 1'b1;
          m_late_launches = '{1, 1};
        end
        if (run_cycles == stop_deadline + 200000) begin
          fail("run did not end after STOP");
          finished = 1'b1;
        end
      end else if (scenario == ScenarioIdleArm && !idle_armed && !load_busy &&
                   run_index < runs) begin
        // A draft program armed while no run is active loads and waits for the draft's first
        // launch of the next run, so START clears the controller's switch
        load_start_due = 1'b1;
        load_busy = 1'b1;
        load_timer = $urandom_range(20, 2);
        idle_armed = 1'b1;
      end else if (abort_timer[0] == 0 && abort_timer[1] == 0 && !h_busy && squash_timer == 0 &&
                   !load_busy) begin
        idle_cycles++;
        if (idle_cycles == 30) begin
          if (run_index == runs) begin
            finished = 1'b1;
            $display(
                "tb_fn_spec_tree: %0d runs, %0d launches, %0d trees, %0d level steps, %0d tree verifies, %0d commits",
                stat_runs, stat_launches, stat_trees, stat_levels, stat_verifies, stat_commits);
            $display(
                "tb_fn_spec_tree: %0d drafts accepted, %0d verifies with a path off the main chain, %0d verifies with pending tokens, %0d trimmed trees",
                stat_accepted, stat_off_chain, stat_pending_verifies, stat_trimmed);
            $display(
                "tb_fn_spec_tree: shapes chain %0d, wide %0d, deep %0d, side parents %0d, random %0d",
                stat_shapes[ShapeChain], stat_shapes[ShapeWide], stat_shapes[ShapeDeep],
                stat_shapes[ShapeSideParents], stat_shapes[ShapeRandom]);
            $display(
                "tb_fn_spec_tree: %0d catch-up steps, %0d chain verifies, %0d target-only steps with pending tokens, %0d faults, %0d parks, %0d switches",
                stat_catch_up, stat_chain_verifies, stat_target_only_pending, stat_faults,
                stat_parks, stat_switches);
            $display(
                "tb_fn_spec_tree: exits with pending tokens to target-only %0d, sequential %0d, parallel %0d",
                stat_changes_pending[ModeTargetOnly], stat_changes_pending[ModeSequential],
                stat_changes_pending[ModeParallel]);
            $display(
                "tb_fn_spec_tree: stops by EOS %0d, by limit %0d, by STOP with the target parked %0d, by STOP without an end condition %0d",
                stat_eos_stops, stat_limit_stops, stat_park_stops, stat_user_stops);
            if (stat_verifies == 0 || stat_off_chain == 0 || stat_pending_verifies == 0)
              fail("coverage: no tree verify, off-chain path or verify with pending tokens");
            if (scenario == ScenarioShapes && stat_trimmed == 0) fail("coverage: no trimmed tree");
            if (scenario == ScenarioChanges && (stat_changes_pending[ModeTargetOnly] == 0 ||
                stat_changes_pending[ModeSequential] == 0 ||
                stat_changes_pending[ModeParallel] == 0))
              fail("coverage: a mode change with pending tokens missing");
            $display(
                "tb_fn_spec_tree: %0d level-0 reads of the root alone failed with the mode changed, %0d of them above a chain",
                stat_lost_roots, stat_lost_above);
            if (scenario == ScenarioChanges && stat_lost_above == 0)
              fail("coverage: no failed level-0 read above a chain");
            if (scenario == ScenarioPark && (stat_parks == 0 || stat_target_only_pending == 0))
              fail("coverage: no park or no target-only step with pending tokens");
            $display(
                "tb_fn_spec_tree: %0d switches completed while a tree drafted, %0d level steps held with a switch waiting, %0d level-0 launches that took a switch",
                stat_switch_held, stat_held_levels, stat_raced_roots);
            if (scenario == ScenarioSwitch && (stat_switches == 0 || stat_held_levels == 0 ||
                stat_raced_roots == 0))
              fail("coverage: no switch held through a tree or taken by a level-0 launch");
            $display(
                "tb_fn_spec_tree: %0d runs whose first draft launch was a level-0 step after a program armed while idle, %0d level steps after them",
                stat_idle_roots, stat_idle_levels);
            if (scenario == ScenarioIdleArm && (stat_idle_roots == 0 || stat_idle_levels == 0))
              fail("coverage: no first level-0 launch after a program armed while idle");
            if (scenario == ScenarioFaults && stat_faults == 0) fail("coverage: no fault");
            $display(
                "tb_fn_spec_tree: %0d level-0 reads withdrawn by a commit, %0d trees started again from the new root, %0d of %0d set-ups missed",
                stat_withdrawn_reads, stat_withdraw_restarts, stat_withdraw_missed,
                stat_withdraw_tries);
            if (scenario == ScenarioWithdraw && (stat_withdrawn_reads == 0 ||
                stat_withdraw_restarts == 0))
              fail("coverage: no level-0 read withdrawn by a commit, or no tree started after one");
            finish_test("tb_fn_spec_tree");
          end else begin
            start_run();
            idle_armed = 1'b0;
            park_after = $urandom_range(8, 2);
            run_verifies = 0;
            run_parked = 1'b0;
            parked_cycles = 0;
            idle_cycles = 0;
          end
        end
      end
    end
  end

  // A commit that withdraws the draft's level-0 step while its history read is still out
  always @(posedge clk) begin
    if (rst_n && dut.g_ctx[Draft].u_ctx.withdraw_i &&
        dut.g_ctx[Draft].u_ctx.plan_q == fn_spec_pkg::PlanRead)
      stat_withdrawn_reads++;
  end

endmodule
