// Step planner of both contexts. From the committed state of the run, the draft round and the
// state of each context it forms the step that each context would run next, and says whether
// that step may be planned now, as a history read or directly as a launch. The gaps to the
// prompt end and to the draft's limit are registered together with the lengths they were formed
// from, and a plan that needs them waits until those lengths are the current ones.

`include "fn_assert.svh"

module fn_spec_plan
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input spec_mode_e                   mode_i,
    input logic            [      31:0] prompt_len_i,
    input logic            [NumCtx-1:0] bank_valid_i,
    input run_state_t                   run_i,
    input draft_state_t                 draft_i,
    input logic                         commit_idle_i,
    input ctx_step_state_t [NumCtx-1:0] status_i,

    output plan_req_t [NumCtx-1:0] plan_o,
    output pos_t                   draft_limit_o
);

  // Distance from a start to a limit, in steps of up to eight tokens
  typedef struct packed {
    logic ahead;
    logic last;
    logic [3:0] count;
  } gap_t;

  function automatic gap_t gap_of(pos_t limit, pos_t start);
    logic [32:0] difference;
    gap_t gap;
    difference = {1'b0, limit} - {1'b0, start};
    gap.ahead  = !difference[32] && difference[31:0] != '0;
    gap.last   = difference <= 33'(TokenLanes);
    gap.count  = gap.last ? difference[3:0] : 4'(TokenLanes);
    return gap;
  endfunction

  logic sequential, draft_usable, draft_idle, drafts_ready;
  pos_t draft_limit;
  gap_t prompt_gap_d, prompt_gap_q;
  gap_t to_committed_d, to_committed_q;
  gap_t to_prompt_end_d, to_prompt_end_q;
  gap_t draft_gap;
  pos_t prompt_full_end_q, catch_up_full_end_q, draft_position_q, draft_finish_q;
  pos_t seen_prompt_len_q, seen_committed_q, seen_length_q;
  logic [DepthW-1:0] seen_count_q;
  logic gaps_valid;
  logic target_free, draft_free;
  logic verify;
  step_t target_step, draft_step;
  step_info_t target_info, draft_info;

  // Planning inputs
  assign sequential = mode_i == ModeSequential;
  assign draft_usable = bank_valid_i[Draft] && !status_i[Draft].parked && !status_i[Draft].aborted;
  assign draft_idle = status_i[Draft].plan == PlanIdle && !status_i[Draft].busy;
  assign drafts_ready = draft_i.round_active && draft_i.count == draft_i.round_depth && draft_idle;
  assign draft_limit = run_i.prompt_done ? run_i.committed : prompt_len_i;

  // Gaps to the prompt end and to both limits of the draft
  assign prompt_gap_d = gap_of(prompt_len_i, run_i.committed);
  assign to_committed_d = gap_of(run_i.committed, draft_i.length);
  assign to_prompt_end_d = gap_of(prompt_len_i, draft_i.length);

  // A subtraction and a compare take most of a cycle, so the gaps and the step ends are
  // registered. They hold for a plan only while the lengths they came from are unchanged, which
  // costs a plan one cycle after every commit, prompt step, draft retirement and START.
  always_ff @(posedge clk_i) begin
    prompt_gap_q <= prompt_gap_d;
    to_committed_q <= to_committed_d;
    to_prompt_end_q <= to_prompt_end_d;
    prompt_full_end_q <= run_i.committed + pos_t'(TokenLanes);
    catch_up_full_end_q <= draft_i.length + pos_t'(TokenLanes);
    draft_position_q <= run_i.committed + pos_t'(draft_i.count);
    draft_finish_q <= run_i.committed + pos_t'(draft_i.count) + pos_t'(1);
    seen_prompt_len_q <= prompt_len_i;
    seen_committed_q <= run_i.committed;
    seen_length_q <= draft_i.length;
    seen_count_q <= draft_i.count;
  end

  assign gaps_valid = seen_prompt_len_q == prompt_len_i && seen_committed_q == run_i.committed
      && seen_length_q == draft_i.length && seen_count_q == draft_i.count;
  assign draft_gap = run_i.prompt_done ? to_committed_q : to_prompt_end_q;

  assign target_free = run_i.active && !run_i.stopping && status_i[Target].plan == PlanIdle
      && !status_i[Target].busy && !status_i[Target].aborted && !status_i[Target].parked
      && commit_idle_i;
  assign draft_free = run_i.active && !run_i.stopping && status_i[Draft].plan == PlanIdle
      && !status_i[Draft].busy && !status_i[Draft].aborted && !status_i[Draft].parked && sequential
      && bank_valid_i[Draft] && commit_idle_i;

  // A sequential target waits for the draft's k tokens unless the draft cannot run
  assign verify = sequential && draft_usable;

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
      target_step.position = run_i.committed;
      target_step.token_ids[0] = run_i.last_token;
      target_info.kind = StepDecode;
      if (verify) begin
        target_step.tokens = 4'(draft_i.round_depth) + 4'd1;
        target_info.depth  = draft_i.round_depth;
        for (int lane = 1; lane < TokenLanes; lane++) begin
          if (lane <= int'(draft_i.round_depth)) begin
            target_step.token_ids[lane] = draft_i.tokens[lane-1];
          end
        end
      end else begin
        target_step.tokens = 4'd1;
      end
    end

    draft_step = '0;
    draft_info = '0;
    if (draft_gap.ahead) begin
      draft_step.tokens = draft_gap.count;
      draft_step.position = draft_i.length;
      draft_info.kind = StepCatchUp;
      draft_info.finish = draft_gap.last ? draft_limit : catch_up_full_end_q;
    end else begin
      draft_step.tokens = 4'd1;
      draft_step.position = draft_position_q;
      draft_step.token_ids[0] = draft_i.count == '0 || !draft_i.round_active ? run_i.last_token
          : draft_i.tokens[draft_i.count-DepthW'(1)];
      draft_info.kind = StepDraft;
      draft_info.finish = draft_finish_q;
    end
  end

  // Target plans, where a decode step needs no gap
  assign plan_o[Target].read = target_free && !run_i.prompt_done && gaps_valid;
  assign plan_o[Target].launch = target_free && run_i.prompt_done && (!verify || drafts_ready);
  assign plan_o[Target].relaunch_allowed = run_i.active && !run_i.stopping && commit_idle_i
      && gaps_valid;
  assign plan_o[Target].info = target_info;
  assign plan_o[Target].step = target_step;

  // A new draft round waits for the target to go idle, so it drafts from a settled commit
  assign plan_o[Draft].read = draft_free && gaps_valid && draft_gap.ahead;
  assign plan_o[Draft].launch = draft_free && gaps_valid && !draft_gap.ahead && run_i.prompt_done
      && !status_i[Target].busy && (!draft_i.round_active || draft_i.count < draft_i.round_depth);
  assign plan_o[Draft].relaunch_allowed = run_i.active && !run_i.stopping && sequential
      && bank_valid_i[Draft] && !draft_i.stale && commit_idle_i && gaps_valid;
  assign plan_o[Draft].info = draft_info;
  assign plan_o[Draft].step = draft_step;

  assign draft_limit_o = draft_limit;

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
  `FN_ASSERT(draft_position_current_a,
             gaps_valid |-> draft_position_q == run_i.committed + pos_t'(draft_i.count))
  `FN_ASSERT(draft_only_sequential_a,
             plan_o[Draft].read || plan_o[Draft].launch |-> mode_i == ModeSequential)

endmodule
