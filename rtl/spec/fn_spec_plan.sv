// Step planner of both contexts. From the committed state of the run, the draft chain and the
// state of each context it forms the step that each context would run next, and says whether
// that step may be planned now, as a history read or directly as a launch. The gaps to the
// prompt end and to the draft's limit are registered together with the lengths they were formed
// from, and a plan that needs them waits until those lengths are the current ones. The same
// holds for the draft's window floor after a program switch, which takes two stages. The switch's
// catch-up takes its tokens from the history window read ahead while the switch is pending. In
// tree mode the draft's steps and the verify come from the tree, and the mode is held as tree
// while a tree is in progress. Every target step leads with the pending tokens.

`include "fn_assert.svh"

module fn_spec_plan
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input spec_mode_e                       mode_i,
    input logic            [          31:0] prompt_len_i,
    input logic            [    NumCtx-1:0] bank_valid_i,
    input logic            [           3:0] draft_cap_log2_i,
    input run_state_t                       run_i,
    input draft_state_t                     draft_i,
    input logic                             commit_idle_i,
    input logic                             commit_landing_i,
    input ctx_step_state_t [    NumCtx-1:0] status_i,
    input logic                             window_covered_i,
    input token_t          [DraftSlots-1:0] window_tokens_i,
    input tree_plan_t                       tree_i,

    output plan_req_t [NumCtx-1:0] plan_o,
    output pos_t                   draft_limit_o,
    output logic      [AheadW-1:0] ahead_o,
    output pos_t                   floor_o,
    output logic                   floor_valid_o,
    output pos_t                   switch_end_o
);

  localparam int unsigned CountW = 4;
  localparam int unsigned PartW = 4;
  localparam int unsigned Parts = PosW / PartW;
  localparam int unsigned HighW = PosW - CountW;

  // Distance from a start to a limit, in steps of up to eight tokens
  typedef struct packed {
    logic ahead;
    logic last;
    logic [CountW-1:0] count;
  } gap_t;

  // Magnitude compare in four-bit parts, so that no borrow runs the full width
  function automatic logic later(pos_t limit, pos_t start);
    logic [Parts-1:0] above, same;
    logic result;
    for (int part = 0; part < Parts; part++) begin
      above[part] = limit[part*PartW+:PartW] > start[part*PartW+:PartW];
      same[part]  = limit[part*PartW+:PartW] == start[part*PartW+:PartW];
    end
    result = above[0];
    for (int part = 1; part < Parts; part++) begin
      result = above[part] || same[part] && result;
    end
    return result;
  endfunction

  // Upper is lower plus one exactly when the two differ in a run of low bits and upper holds a
  // one at the top of that run and zeros below it. This needs no carry chain.
  function automatic logic one_above(logic [HighW-1:0] upper, logic [HighW-1:0] lower);
    logic [HighW-1:0] differ, run_top;
    differ  = upper ^ lower;
    run_top = differ & ~(differ >> 1);
    return differ[0] && ((differ >> 1) & ~differ) == '0 && (upper & differ) == run_top;
  endfunction

  // The gap is short when the high parts are equal, or one apart with a borrow from the low
  // part, and the low difference is at most eight
  function automatic gap_t gap_of(pos_t limit, pos_t start);
    logic [CountW:0] low;
    logic near;
    gap_t gap;
    low = {1'b0, limit[CountW-1:0]} - {1'b0, start[CountW-1:0]};
    near = low[CountW] ? one_above(limit[PosW-1:CountW], start[PosW-1:CountW]) :
        limit[PosW-1:CountW] == start[PosW-1:CountW];
    gap.ahead = later(limit, start);
    gap.last = near && low[CountW-1:0] <= CountW'(TokenLanes);
    gap.count = gap.last ? low[CountW-1:0] : CountW'(TokenLanes);
    return gap;
  endfunction

  logic sequential, parallel, tree_mode, drafting_mode;
  logic draft_usable, draft_idle, drafts_ready;
  pos_t draft_limit;
  gap_t prompt_gap_d, prompt_gap_q;
  gap_t to_committed_d, to_committed_q;
  gap_t to_prompt_end_d, to_prompt_end_q;
  gap_t draft_gap;
  pos_t prompt_full_end_q, catch_up_full_end_q, chain_finish_q;
  logic root_past_d;
  logic [2:0] root_behind_d;
  logic root_fits_q, root_past_q;
  logic [2:0] root_behind_q;
  pos_t root_finish_q;
  logic [AheadW-1:0] ahead_q;
  pos_t seen_prompt_len_q, seen_committed_q, seen_length_q;
  logic gaps_valid;
  logic target_free, draft_free;
  logic verify;
  logic chain, chain_allowed;
  logic [AheadW-1:0] front_depth, front_end, chain_end;
  step_t target_step, draft_step;
  step_info_t target_info, draft_info;

  // Planning inputs
  assign sequential = mode_i == ModeSequential && !tree_i.active;
  assign parallel = mode_i == ModeParallel && !tree_i.active;
  assign tree_mode = mode_i == ModeTree || tree_i.active;
  assign drafting_mode = sequential || parallel || tree_mode;
  assign draft_usable = bank_valid_i[Draft] && !status_i[Draft].parked && !status_i[Draft].aborted;
  assign draft_idle = status_i[Draft].plan == PlanIdle && !status_i[Draft].busy
      && !status_i[Draft].squashing;
  assign draft_limit = run_i.prompt_done ? run_i.committed : prompt_len_i;

  // Gaps to the prompt end and to both limits of the draft
  assign prompt_gap_d = gap_of(prompt_len_i, run_i.committed);
  assign to_committed_d = gap_of(run_i.committed, draft_i.length);
  assign to_prompt_end_d = gap_of(prompt_len_i, draft_i.length);

  // The level-0 step of a tree reads from the draft's valid length up to the root, c, or the
  // root alone when a chain was drafted above it
  assign root_past_d = later(draft_i.length, run_i.committed);
  assign root_behind_d = run_i.committed[2:0] - draft_i.length[2:0];

  // The gaps and the step ends do not fit the cycle together with the plan select, so they are
  // registered. They hold for a plan only while the lengths they came from are unchanged, which
  // costs a plan one cycle after every commit, prompt step, draft retirement and START. The
  // drafts above Lt are never more than 15, so their count needs only the low bits.
  always_ff @(posedge clk_i) begin
    prompt_gap_q <= prompt_gap_d;
    to_committed_q <= to_committed_d;
    to_prompt_end_q <= to_prompt_end_d;
    prompt_full_end_q <= run_i.committed + pos_t'(TokenLanes);
    catch_up_full_end_q <= draft_i.length + pos_t'(TokenLanes);
    chain_finish_q <= draft_i.length + pos_t'(1);
    root_past_q <= root_past_d;
    root_fits_q <= root_past_d || to_committed_d.last && to_committed_d.count < CountW'(TokenLanes);
    root_behind_q <= root_behind_d;
    root_finish_q <= run_i.committed + pos_t'(1);
    ahead_q <= draft_i.length[AheadW-1:0] - run_i.committed[AheadW-1:0];
    seen_prompt_len_q <= prompt_len_i;
    seen_committed_q <= run_i.committed;
    seen_length_q <= draft_i.length;
  end

  assign gaps_valid = seen_prompt_len_q == prompt_len_i && seen_committed_q == run_i.committed
      && seen_length_q == draft_i.length;
  assign draft_gap = run_i.prompt_done ? to_committed_q : to_prompt_end_q;

  // Window floor for a switch of draft program, F = max(0, Lt - W) with W = C - 16, and the
  // catch-up from F. The capacity is registered at the input, because a 33-bit subtraction
  // behind the port's input delay does not fit the cycle. The second stage works on the first
  // stage's floor.
  logic [3:0] cap_log2_q;
  pos_t window;
  logic [32:0] floor_difference;
  pos_t floor_q, floor_from_q;
  logic [3:0] floor_cap_q;
  gap_t switch_to_committed_q, switch_to_prompt_end_q, switch_gap;
  pos_t switch_full_end_q, switch_from_q, switch_prompt_len_q;
  logic [3:0] switch_cap_q;
  logic floor_valid;
  pos_t switch_end;

  assign window = (pos_t'(1) << cap_log2_q) - pos_t'(KvSpareSlots);
  assign floor_difference = {1'b0, run_i.kv_length} - {1'b0, window};

  always_ff @(posedge clk_i) begin
    cap_log2_q <= draft_cap_log2_i;
    floor_q <= floor_difference[32] ? '0 : floor_difference[31:0];
    floor_from_q <= run_i.kv_length;
    floor_cap_q <= cap_log2_q;
    switch_to_committed_q <= gap_of(run_i.committed, floor_q);
    switch_to_prompt_end_q <= gap_of(prompt_len_i, floor_q);
    switch_full_end_q <= floor_q + pos_t'(TokenLanes);
    switch_from_q <= floor_from_q;
    switch_cap_q <= floor_cap_q;
    switch_prompt_len_q <= prompt_len_i;
  end

  assign floor_valid = floor_from_q == run_i.kv_length && floor_cap_q == draft_cap_log2_i
      && switch_from_q == run_i.kv_length && switch_cap_q == draft_cap_log2_i
      && switch_prompt_len_q == prompt_len_i;
  assign switch_gap = run_i.prompt_done ? switch_to_committed_q : switch_to_prompt_end_q;
  assign switch_end = switch_gap.last ? draft_limit : switch_full_end_q;

  assign target_free = run_i.active && !run_i.stopping && status_i[Target].plan == PlanIdle
      && !status_i[Target].busy && !status_i[Target].aborted && !status_i[Target].parked
      && commit_idle_i;

  // In adaptive parallel mode the draft also plans while a commit is on its way, except in the
  // cycle the commit lands, which may roll the chain back
  assign draft_free = run_i.active && !run_i.stopping && status_i[Draft].plan == PlanIdle
      && !status_i[Draft].busy && !status_i[Draft].aborted && !status_i[Draft].squashing
      && !status_i[Draft].parked && drafting_mode && bank_valid_i[Draft] && !draft_i.floor_due
      && (parallel ? !commit_landing_i : commit_idle_i);

  // A drafting target waits for the draft's k tokens unless the draft cannot run. A tree that
  // reached its verify no longer needs the draft.
  assign verify = drafting_mode && draft_usable || tree_i.verify_ready;

  // The chain: drafts above Lt, the bonus guess and the next round in adaptive parallel mode
  assign chain = run_i.prompt_done && !draft_gap.ahead;
  assign front_depth = AheadW'(draft_i.front_depth);
  assign front_end = front_depth + AheadW'(1);
  assign chain_end = front_end + AheadW'(draft_i.next_depth);
  assign drafts_ready = chain && gaps_valid && draft_i.front_active && ahead_q >= front_depth
      && (parallel || draft_idle);

  always_comb begin
    if (!draft_i.front_active) begin
      chain_allowed = ahead_q == '0;
    end else if (ahead_q < front_depth) begin
      chain_allowed = 1'b1;
    end else if (!parallel) begin
      chain_allowed = 1'b0;
    end else if (draft_i.next_active) begin
      chain_allowed = ahead_q < chain_end;
    end else begin
      chain_allowed = ahead_q <= front_end;
    end
  end

  // Step parameters
  always_comb begin
    target_step = '0;
    target_info = '0;
    if (!run_i.prompt_done) begin
      target_step.tokens = prompt_gap_q.count;
      target_step.position = run_i.committed;
      target_info.kind = StepPrompt;
      target_info.last_prompt = prompt_gap_q.last;
      target_info.finish = prompt_gap_q.last ? prompt_len_i : prompt_full_end_q;
    end else begin
      target_step.position = run_i.kv_length;
      target_info.kind = StepDecode;
      target_info.pending = run_i.pending;
      for (int lane = 0; lane < TokenLanes; lane++) begin
        if (lane < int'(run_i.pending)) begin
          target_step.token_ids[lane] = run_i.pending_tokens[lane];
        end else if (lane == int'(run_i.pending)) begin
          target_step.token_ids[lane] = run_i.last_token;
        end else if (verify && lane - int'(run_i.pending) <= int'(draft_i.front_depth)) begin
          target_step.token_ids[lane] = draft_i.tokens[run_i.committed[DraftSlotW-1:0]
              +DraftSlotW'(lane-int'(run_i.pending))];
        end
      end
      if (verify) begin
        target_step.tokens = 4'(run_i.pending) + 4'(draft_i.front_depth) + 4'd1;
        target_info.depth = draft_i.front_depth;
        target_info.parallel = parallel;
      end else begin
        target_step.tokens = 4'(run_i.pending) + 4'd1;
      end
    end

    draft_step = '0;
    draft_info = '0;
    draft_step.floor = draft_i.floor;
    if (tree_i.active) begin
      draft_step = tree_i.level_step;
      draft_info = tree_i.level_info;
    end else if (draft_i.switch_pending) begin
      draft_step.tokens = switch_gap.count;
      draft_step.position = floor_q;
      draft_step.floor = floor_q;
      for (int lane = 0; lane < TokenLanes; lane++) begin
        if (4'(lane) < switch_gap.count) begin
          draft_step.token_ids[lane] = window_tokens_i[floor_q[DraftSlotW-1:0]+DraftSlotW'(lane)];
        end
      end
      draft_info.kind = StepCatchUp;
      draft_info.switch_bank = 1'b1;
      draft_info.finish = switch_end;
    end else if (tree_mode && run_i.prompt_done && root_fits_q) begin
      draft_step.tokens = root_past_q ? 4'd1 : 4'(root_behind_q) + 4'd1;
      draft_step.position = root_past_q ? run_i.committed : draft_i.length;
      draft_info.kind = StepDraft;
      draft_info.tree = 1'b1;
      draft_info.finish = root_finish_q;
    end else if (draft_gap.ahead) begin
      draft_step.tokens = draft_gap.count;
      draft_step.position = draft_i.length;
      draft_info.kind = StepCatchUp;
      draft_info.finish = draft_gap.last ? draft_limit : catch_up_full_end_q;
    end else begin
      draft_step.tokens = 4'd1;
      draft_step.position = draft_i.length;
      draft_step.token_ids[0] = ahead_q == '0 ? run_i.last_token
          : draft_i.tokens[draft_i.length[DraftSlotW-1:0]];
      draft_info.kind = StepDraft;
      draft_info.finish = chain_finish_q;
    end

    target_step.region = chain_region(target_step.position);
    if (!tree_i.active) begin
      draft_step.region = chain_region(draft_step.position);
    end

    if (tree_i.verify_ready) begin
      target_step = tree_i.verify_step;
      target_info = tree_i.verify_info;
    end
  end

  // Target plans, where a target-only decode step needs no gap
  assign plan_o[Target].read = target_free && !run_i.prompt_done && gaps_valid;
  assign plan_o[Target].launch = target_free && run_i.prompt_done
      && (!verify || (tree_mode ? tree_i.verify_ready : drafts_ready));
  assign plan_o[Target].relaunch_allowed = run_i.active && !run_i.stopping && commit_idle_i
      && gaps_valid;
  assign plan_o[Target].info = target_info;
  assign plan_o[Target].step = target_step;

  // A sequential round waits for the target to go idle, so it drafts from a settled commit. A
  // tree in progress comes first, so its draft program is held until it ends. A pending program
  // switch comes next and launches its catch-up once the history window holds the step's
  // entries.
  always_comb begin
    plan_o[Draft].read   = 1'b0;
    plan_o[Draft].launch = 1'b0;
    if (tree_i.active) begin
      plan_o[Draft].launch = draft_free && tree_i.level_ready;
    end else if (draft_i.switch_pending) begin
      plan_o[Draft].launch = draft_free && floor_valid && switch_gap.ahead && window_covered_i;
    end else if (tree_mode && run_i.prompt_done && root_fits_q) begin
      plan_o[Draft].read = draft_free && gaps_valid && !status_i[Target].busy;
    end else if (draft_gap.ahead) begin
      plan_o[Draft].read = draft_free && gaps_valid;
    end else begin
      plan_o[Draft].launch = draft_free && gaps_valid && run_i.prompt_done && chain_allowed
          && (parallel || !status_i[Target].busy);
    end
  end
  assign plan_o[Draft].relaunch_allowed = run_i.active && !run_i.stopping && drafting_mode
      && bank_valid_i[Draft] && !draft_i.stale && !draft_i.switch_pending && !draft_i.floor_due
      && commit_idle_i && gaps_valid;
  assign plan_o[Draft].info = draft_info;
  assign plan_o[Draft].step = draft_step;

  assign draft_limit_o = draft_limit;
  assign ahead_o = ahead_q;
  assign floor_o = floor_q;
  assign floor_valid_o = floor_valid;
  assign switch_end_o = switch_end;

  // Checks
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_check
    `FN_ASSERT(read_or_launch_a, !(plan_o[ctx].read && plan_o[ctx].launch))
    `FN_ASSERT(plan_only_idle_a,
               plan_o[ctx].read || plan_o[ctx].launch |->
                   status_i[ctx].plan == PlanIdle && !status_i[ctx].busy)
    `FN_ASSERT(plan_tokens_a,
               plan_o[ctx].read || plan_o[ctx].launch |->
                   plan_o[ctx].step.tokens >= 4'd1 && plan_o[ctx].step.tokens <= 4'(TokenLanes))
  end
  `FN_ASSERT(prompt_gap_current_a, gaps_valid |-> prompt_gap_q == prompt_gap_d)
  `FN_ASSERT(to_committed_current_a, gaps_valid |-> to_committed_q == to_committed_d)
  `FN_ASSERT(to_prompt_end_current_a, gaps_valid |-> to_prompt_end_q == to_prompt_end_d)
  `FN_ASSERT(chain_bound_a, gaps_valid && chain |-> ahead_q < AheadW'(DraftSlots))
  // Outside a tree the draft is above c only in an open round. A tree holds V at the root plus
  // one from its level-0 step to its verify, whose commit puts c at or above it.
  `FN_ASSERT(front_at_lt_a,
             gaps_valid && chain && !draft_i.front_active && !tree_i.active |-> ahead_q == '0)
  `FN_ASSERT(switch_catch_up_a, draft_i.switch_pending && floor_valid |-> switch_gap.ahead)
  `FN_ASSERT(
      draft_only_drafting_a,
      plan_o[Draft].read || plan_o[Draft].launch |-> mode_i != ModeTargetOnly || tree_i.active)

endmodule
