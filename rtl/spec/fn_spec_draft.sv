// Draft chain of the speculation controller: the draft's valid length and window floor, the
// drafted tokens above Lt and the rounds being drafted. A retiring draft step extends the chain,
// and a commit either keeps it or rolls it back to the new Lt, squashing a wrong step in flight.
// A program switch moves the floor, either with the launch that takes it or once the draft is idle.

`include "fn_assert.svh"

module fn_spec_draft
  import fn_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Run start
    input logic                start_i,
    input pos_t                seed_length_i,
    input logic [  DepthW-1:0] depth_i,
    input logic [PendingW-1:0] pending_i,

    // Program loads of the draft
    input logic draft_load_start_i,
    input logic draft_load_done_i,
    input logic draft_load_error_i,

    // Plan and launch
    input logic                    plan_read_i,
    input logic                    plan_launch_i,
    input step_kind_e              plan_kind_i,
    input logic                    plan_tree_i,
    input logic       [AheadW-1:0] ahead_i,
    input logic                    launch_i,
    input logic                    launch_switch_i,
    input logic                    bank_hold_i,
    input pos_t                    launch_position_i,
    input pos_t                    launch_floor_i,
    input pos_t                    floor_i,
    input logic                    floor_valid_i,

    // Running step
    input logic       retire_i,
    input step_kind_e run_kind_i,
    input logic       run_tree_i,
    input logic       run_level_step_i,
    input pos_t       run_position_i,
    input pos_t       run_finish_i,
    input token_t     result_i,
    input logic       drafting_i,

    // The record and the status are shared types, of which the chain reads some fields, and
    // only the draft's bit of the abort vector is read
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_rec_t                  record_i,
    input ctx_step_state_t              status_i,
    input logic            [NumCtx-1:0] fault_abort_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit and abort
    input logic commit_apply_i,
    input pos_t limit_i,

    output draft_state_t draft_o,
    output logic         squash_o,
    output logic         withdraw_o,
    output logic         unplanned_switch_o
);

  // Chain state
  pos_t draft_length_d, draft_length_q;
  pos_t draft_floor_d, draft_floor_q;
  token_t [DraftSlots-1:0] draft_tokens_d, draft_tokens_q;
  logic front_active_d, front_active_q;
  logic [DepthW-1:0] front_depth_d, front_depth_q;
  logic next_active_d, next_active_q;
  logic [DepthW-1:0] next_depth_d, next_depth_q;
  logic draft_stale_d, draft_stale_q;
  logic switch_pending_d, switch_pending_q;
  logic floor_due_d, floor_due_q;

  // Rollback at a commit. A parallel verify keeps the chain when it accepted every draft and its
  // bonus equals the draft's guess for that entry, or the guess is not drafted yet. Otherwise
  // every draft step at or above the new Lt was drafted from a wrong token, so the step in
  // flight is squashed and the valid length is clamped to the new Lt. A step that retires in the
  // same cycle needs no squash, because the clamp takes its finish back to the new Lt.
  logic guess_match, keep_chain, chain_wrong, draft_chain_step;
  (* keep *) logic length_below_commit;

  assign length_below_commit = draft_length_q < record_i.committed;
  assign guess_match = draft_tokens_q[record_i.committed[DraftSlotW-1:0]] == record_i.last;
  assign keep_chain = record_i.parallel && record_i.full && front_active_q
      && front_depth_q == record_i.depth && (length_below_commit || guess_match);
  assign chain_wrong = commit_apply_i && record_i.parallel && !keep_chain && !length_below_commit;
  assign draft_chain_step = run_kind_i == StepDraft && !run_tree_i;
  assign squash_o = chain_wrong && drafting_i && !draft_stale_q;

  // Any other commit marks a draft step in flight as stale, and withdraws one that is planned
  assign withdraw_o = commit_apply_i && !record_i.parallel && drafting_i;

  // Clamps of the draft's valid length. Each compare is formed from registers for every length
  // the clamp could see, so END and the fault abort only select among the results. The results
  // are kept as nets, because synthesis would otherwise share one compare behind the END select.
  logic draft_retire, clamp_commit, clamp_abort;
  (* keep *) logic commit_below_finish, commit_below_length;
  (* keep *) logic limit_below_commit, limit_below_finish, limit_below_length;

  assign commit_below_finish = record_i.committed < run_finish_i;
  assign commit_below_length = record_i.committed < draft_length_q;
  assign limit_below_commit  = limit_i < record_i.committed;
  assign limit_below_finish  = limit_i < run_finish_i;
  assign limit_below_length  = limit_i < draft_length_q;

  always_comb begin
    draft_retire = retire_i && !draft_stale_q;
    clamp_commit = !(record_i.parallel && keep_chain)
        && ((draft_retire && commit_below_finish) || (!draft_retire && commit_below_length));
    if (commit_apply_i && clamp_commit) begin
      clamp_abort = limit_below_commit;
    end else begin
      clamp_abort = (draft_retire && limit_below_finish) || (!draft_retire && limit_below_length);
    end
  end

  // A launch of the draft takes a completed program load with it, unless it is a level step of a
  // tree in progress, which keeps the running bank. A round leaves room in the verify for the
  // pending tokens.
  logic switch_launch, switch_now, switch_unplanned;
  logic [DepthW-1:0] depth_room, depth_read;
  logic settled;

  assign switch_launch = launch_i && !bank_hold_i;
  assign switch_now = switch_pending_q || (draft_load_done_i && !draft_load_error_i);
  assign switch_unplanned = switch_launch && !launch_switch_i && switch_now;
  assign depth_room = DepthW'(MaxDraftDepth) - DepthW'(pending_i);
  assign depth_read = depth_i > depth_room ? depth_room : depth_i;
  assign settled = status_i.plan == PlanIdle && !status_i.busy && !status_i.aborted
      && !status_i.squashing;

  // Next state
  always_comb begin
    draft_length_d = draft_length_q;
    draft_floor_d = draft_floor_q;
    draft_tokens_d = draft_tokens_q;
    front_active_d = front_active_q;
    front_depth_d = front_depth_q;
    next_active_d = next_active_q;
    next_depth_d = next_depth_q;
    draft_stale_d = draft_stale_q;
    switch_pending_d = switch_pending_q;
    floor_due_d = floor_due_q;

    // Rounds, each started by its first draft step
    if (plan_read_i || plan_launch_i) begin
      draft_stale_d = 1'b0;
    end
    if (plan_launch_i && plan_kind_i == StepDraft && !plan_tree_i) begin
      if (!front_active_q) begin
        front_active_d = 1'b1;
        front_depth_d  = depth_read;
      end else if (!next_active_q && ahead_i == AheadW'(front_depth_q) + AheadW'(1)) begin
        next_active_d = 1'b1;
        next_depth_d  = depth_read;
      end
    end

    // Program switch. A launch that switches banks without having been planned as a switch,
    // because the load completed while it waited, runs with the old floor, so it is ignored and
    // the floor is moved once the draft is idle again.
    if (draft_load_done_i && !draft_load_error_i) begin
      switch_pending_d = 1'b1;
    end
    if (draft_load_start_i || switch_launch) begin
      switch_pending_d = 1'b0;
    end
    if (switch_unplanned) begin
      draft_stale_d = 1'b1;
      floor_due_d   = 1'b1;
    end

    // A tree starts from the root, so a chain drafted above it is dropped, and the valid length
    // goes back to the root with it at the level-0 plan. A tree lost before its level-0 step
    // retires, by a failed history read, then leaves nothing above c for the chain rules of
    // whatever mode comes next, which plan from c only when no round is open.
    if ((plan_read_i || plan_launch_i) && plan_tree_i) begin
      front_active_d = 1'b0;
      next_active_d  = 1'b0;
    end
    if (plan_read_i && plan_tree_i && limit_below_length) begin
      draft_length_d = limit_i;
    end

    // Retirement. Level steps past level 0 append above the valid length and never raise it.
    if (draft_retire && !run_level_step_i) begin
      draft_length_d = run_finish_i;
      if (draft_chain_step) begin
        draft_tokens_d[run_position_i[DraftSlotW-1:0]+DraftSlotW'(1)] = result_i;
      end
    end

    // Draft tokens past the new commit are no longer trusted, except for a kept chain, whose
    // next round becomes the front one
    if (commit_apply_i) begin
      if (clamp_commit) begin
        draft_length_d = record_i.committed;
      end
      if (record_i.parallel && keep_chain) begin
        front_active_d = next_active_q;
        front_depth_d  = next_depth_q;
      end else begin
        front_active_d = 1'b0;
      end
      next_active_d = 1'b0;
      if (!record_i.parallel && drafting_i) begin
        draft_stale_d = 1'b1;
      end
    end

    // Abort
    if (fault_abort_i[Draft]) begin
      front_active_d = 1'b0;
      next_active_d  = 1'b0;
      if (clamp_abort) begin
        draft_length_d = limit_i;
      end
    end

    // The floor of a switch wins over the clamps of this cycle, because the bank has switched
    // even if a fault drops the step
    if (launch_i && launch_switch_i) begin
      draft_length_d = launch_position_i;
      draft_floor_d  = launch_floor_i;
      front_active_d = 1'b0;
      next_active_d  = 1'b0;
    end

    // Floor of a switch that was not planned
    if (floor_due_q && floor_valid_i && settled) begin
      draft_length_d = floor_i;
      draft_floor_d = floor_i;
      front_active_d = 1'b0;
      next_active_d = 1'b0;
      floor_due_d = 1'b0;
    end

    // Run start
    if (start_i) begin
      draft_length_d = seed_length_i;
      draft_floor_d = '0;
      front_active_d = 1'b0;
      next_active_d = 1'b0;
      draft_stale_d = 1'b0;
      switch_pending_d = 1'b0;
      floor_due_d = 1'b0;
    end
  end

  // State registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draft_length_q <= '0;
      draft_floor_q <= '0;
      front_active_q <= 1'b0;
      front_depth_q <= DepthW'(1);
      next_active_q <= 1'b0;
      next_depth_q <= DepthW'(1);
      draft_stale_q <= 1'b0;
      switch_pending_q <= 1'b0;
      floor_due_q <= 1'b0;
    end else begin
      draft_length_q <= draft_length_d;
      draft_floor_q <= draft_floor_d;
      front_active_q <= front_active_d;
      front_depth_q <= front_depth_d;
      next_active_q <= next_active_d;
      next_depth_q <= next_depth_d;
      draft_stale_q <= draft_stale_d;
      switch_pending_q <= switch_pending_d;
      floor_due_q <= floor_due_d;
    end
  end

  // Draft tokens are read only under the state above, so they need no reset
  always_ff @(posedge clk_i) begin
    draft_tokens_q <= draft_tokens_d;
  end

  assign unplanned_switch_o = switch_unplanned;

  assign draft_o = '{
          length: draft_length_q,
          floor: draft_floor_q,
          tokens: draft_tokens_q,
          front_active: front_active_q,
          front_depth: front_depth_q,
          next_active: next_active_q,
          next_depth: next_depth_q,
          stale: draft_stale_q,
          switch_pending: switch_pending_q,
          floor_due: floor_due_q
      };

  // Checks
  logic chain_running;

  assign chain_running = status_i.busy && draft_chain_step && !draft_stale_q;

  `FN_ASSERT(next_after_front_a, next_active_q |-> front_active_q)
  `FN_ASSERT(switch_not_held_a, launch_i && launch_switch_i |-> !bank_hold_i)
  `FN_ASSERT(chain_step_at_length_a, chain_running |-> run_position_i == draft_length_q)
  // The register port refuses a depth of 0 and resets it to 1
  `FN_ASSERT(depth_nonzero_a, depth_i != '0)

endmodule
