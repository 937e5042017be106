// Speculation controller: run control, step launches, verification and commits for both contexts.
// Each context plans its next step from committed state whenever it is idle, so a relaunch after
// a fault is an ordinary plan. The target runs prompt steps from the token history and then one
// decode step per commit, which in sequential mode verifies the k tokens the draft has just
// drafted. A target step commits only after the history write of its new tokens is answered OKAY.

`include "fn_assert.svh"

module fn_spec
  import fn_pkg::*;
  import fn_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input run_cfg_t                    run_cfg_i,
    input logic                        run_start_i,
    input logic                        run_stop_i,
    input logic     [NumCtx-1:0][31:0] kv_seed_len_i,
    input logic     [NumCtx-1:0]       bank_valid_i,

    // Launch and retire
    output logic    launch_valid_o,
    input  logic    launch_ready_i,
    output launch_t launch_o,
    input  logic    end_valid_i,
    input  ctx_t    end_ctx_i,

    // Squash
    output logic [NumCtx-1:0] squash_req_o,
    input logic [NumCtx-1:0] squash_done_i,
    input logic [NumCtx-1:0] fault_abort_i,
    input logic [NumCtx-1:0] retry_allowed_i,
    output logic [NumCtx-1:0] parked_o,
    output ctx_state_e [NumCtx-1:0] ctx_state_o,
    output logic hist_fault_valid_o,
    output ext_addr_t hist_fault_addr_o,

    // HANDOFF commands and argmax updates
    input  logic                     cmd_valid_i,
    output logic                     cmd_ready_o,
    input  cmd_t                     cmd_i,
    output logic                     cpl_valid_o,
    output cpl_t                     cpl_o,
    input  epoch_t      [NumCtx-1:0] epoch_i,
    input  logic                     argmax_valid_i,
    input  argmax_upd_t              argmax_i,

    // Token history
    output logic      hist_req_valid_o,
    input  logic      hist_req_ready_i,
    output hist_req_t hist_req_o,
    input  logic      hist_rsp_valid_i,
    input  hist_rsp_t hist_rsp_i,

    // Status and events
    output logic                    run_active_o,
    output logic                    run_done_o,
    output logic [      31:0]       committed_o,
    output logic [      31:0]       generated_o,
    output logic [NumCtx-1:0][31:0] kv_len_o,
    output logic                    token_commit_o,
    output logic [       3:0]       accepted_o,
    output logic [       3:0]       rejected_o,
    output logic                    squash_event_o
);

  localparam int unsigned Target = 0;
  localparam int unsigned Draft = 1;
  localparam int unsigned DepthW = 3;

  typedef enum logic [1:0] {
    StepPrompt,
    StepDecode,
    StepCatchUp,
    StepDraft
  } step_kind_e;

  typedef enum logic [1:0] {
    PlanIdle,
    PlanRead,
    PlanLaunch
  } plan_e;

  typedef enum logic [1:0] {
    CommitIdle,
    CommitVerify,
    CommitWrite,
    CommitWait
  } commit_e;

  typedef enum logic [1:0] {
    ClientCommit,
    ClientTarget,
    ClientDraft
  } client_e;

  // What the controller keeps about a planned or running step besides its launch parameters
  typedef struct packed {
    step_kind_e kind;
    logic last_prompt;
    logic [DepthW-1:0] depth;
    pos_t finish;
  } step_info_t;

  typedef struct packed {
    logic [3:0] accepted;
    logic [DepthW-1:0] depth;
    logic [3:0] count;
    token_t [TokenLanes-1:0] tokens;
    pos_t entry;
    pos_t committed;
    logic [31:0] generated;
    token_t last;
    logic stop;
  } commit_rec_t;

  // Run state
  logic run_active_d, run_active_q;
  logic stopping_d, stopping_q;
  logic prompt_done_d, prompt_done_q;
  pos_t committed_d, committed_q;
  logic [31:0] generated_d, generated_q;
  token_t last_token_d, last_token_q;

  // Draft state
  pos_t draft_length_d, draft_length_q;
  logic [DepthW-1:0] draft_count_d, draft_count_q;
  logic round_active_d, round_active_q;
  logic [DepthW-1:0] round_depth_d, round_depth_q;
  token_t [MaxDraftDepth-1:0] draft_tokens_d, draft_tokens_q;
  logic draft_stale_d, draft_stale_q;

  // Context state
  plan_e [NumCtx-1:0] plan_d, plan_q;
  logic [NumCtx-1:0] plan_sent_d, plan_sent_q;
  logic [NumCtx-1:0] plan_drop_d, plan_drop_q;
  step_info_t [NumCtx-1:0] plan_info_d, plan_info_q;
  step_t [NumCtx-1:0] plan_step_d, plan_step_q;
  logic [NumCtx-1:0] busy_d, busy_q;
  step_info_t [NumCtx-1:0] run_info_d, run_info_q;
  step_t [NumCtx-1:0] run_step_d, run_step_q;
  logic [NumCtx-1:0] abort_d, abort_q;
  logic [NumCtx-1:0] relaunch_held_d, relaunch_held_q;
  logic [NumCtx-1:0] parked_d, parked_q;
  token_t [NumCtx-1:0][TokenLanes-1:0] results_d, results_q;

  // Commit state
  commit_e commit_d, commit_q;
  commit_rec_t record_d, record_q;
  client_e client_d, client_q;

  // Launch port
  ctx_t select_d, select_q;
  logic hold_d, hold_q;

  // Events
  logic run_done_d, run_done_q;
  logic token_commit_d, token_commit_q;
  logic [NumCtx-1:0] parked_event_d, parked_event_q;
  logic [3:0] accepted_d, accepted_q;
  logic [3:0] rejected_d, rejected_q;

  // Argmax and HANDOFF
  logic [NumCtx-1:0] argmax_clear;
  logic result_valid;
  ctx_t result_ctx;
  token_t [TokenLanes-1:0] result_tokens;

  fn_spec_argmax u_argmax (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .epoch_i        (epoch_i),
      .clear_i        (argmax_clear),
      .argmax_valid_i (argmax_valid_i),
      .argmax_i       (argmax_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .cpl_valid_o    (cpl_valid_o),
      .cpl_o          (cpl_o),
      .result_valid_o (result_valid),
      .result_ctx_o   (result_ctx),
      .result_tokens_o(result_tokens)
  );

  // History client
  logic hist_op_valid, hist_op_ready, hist_op_write;
  logic [31:0] hist_op_index;
  logic [3:0] hist_op_count;
  logic [HistMaxEntries-1:0][31:0] hist_op_data;
  logic hist_done, hist_error;
  logic [HistMaxEntries-1:0][31:0] hist_data;
  client_e hist_client;

  fn_spec_hist u_hist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .base_i          (run_cfg_i.hist_base),
      .size_log2_i     (run_cfg_i.hist_size_log2),
      .op_valid_i      (hist_op_valid),
      .op_ready_o      (hist_op_ready),
      .op_write_i      (hist_op_write),
      .op_index_i      (hist_op_index),
      .op_count_i      (hist_op_count),
      .op_data_i       (hist_op_data),
      .done_valid_o    (hist_done),
      .done_error_o    (hist_error),
      .done_data_o     (hist_data),
      .hist_req_valid_o(hist_req_valid_o),
      .hist_req_ready_i(hist_req_ready_i),
      .hist_req_o      (hist_req_o),
      .hist_rsp_valid_i(hist_rsp_valid_i),
      .hist_rsp_i      (hist_rsp_i)
  );

  // Verification and commit size
  logic commit_start;
  logic check_done;
  logic [3:0] check_accepted;
  logic [3:0] check_count;
  token_t [TokenLanes-1:0] check_tokens;
  pos_t check_entry;
  pos_t check_committed;
  logic [31:0] check_generated;
  token_t check_last;
  logic check_stop;

  fn_spec_commit u_commit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (commit_start),
      .prompt_i    (run_info_q[Target].kind == StepPrompt),
      .position_i  (run_step_q[Target].position),
      .tokens_i    (run_step_q[Target].tokens),
      .depth_i     (run_info_q[Target].depth),
      .step_ids_i  (run_step_q[Target].token_ids),
      .results_i   (results_q[Target]),
      .max_tokens_i(run_cfg_i.max_tokens),
      .generated_i (generated_q),
      .eos_enable_i(run_cfg_i.eos_enable),
      .eos_id_i    (run_cfg_i.eos_id),
      .done_o      (check_done),
      .accepted_o  (check_accepted),
      .count_o     (check_count),
      .tokens_o    (check_tokens),
      .entry_o     (check_entry),
      .committed_o (check_committed),
      .generated_o (check_generated),
      .last_o      (check_last),
      .stop_o      (check_stop)
  );

  // Planning inputs
  logic sequential, draft_usable, draft_idle, drafts_ready;
  logic [32:0] prompt_gap, draft_gap;
  pos_t draft_limit;
  logic draft_behind;
  logic [3:0] prompt_count, catch_up_count;
  logic prompt_last, catch_up_last;
  logic target_free, draft_free;
  logic target_read, target_launch, draft_read, draft_launch;
  logic verify;
  step_t target_step, draft_step;
  step_info_t target_info, draft_info;

  assign sequential = run_cfg_i.mode == ModeSequential;
  assign draft_usable = bank_valid_i[Draft] && !parked_q[Draft] && !abort_q[Draft];
  assign draft_idle = plan_q[Draft] == PlanIdle && !busy_q[Draft];
  assign drafts_ready = round_active_q && draft_count_q == round_depth_q && draft_idle;

  assign prompt_gap = {1'b0, run_cfg_i.prompt_len} - {1'b0, committed_q};
  assign prompt_last = prompt_gap <= 33'(TokenLanes);
  assign prompt_count = prompt_last ? prompt_gap[3:0] : 4'(TokenLanes);

  assign draft_limit = prompt_done_q ? committed_q : run_cfg_i.prompt_len;
  assign draft_gap = {1'b0, draft_limit} - {1'b0, draft_length_q};
  assign draft_behind = !draft_gap[32] && draft_gap[31:0] != '0;
  assign catch_up_last = draft_gap <= 33'(TokenLanes);
  assign catch_up_count = catch_up_last ? draft_gap[3:0] : 4'(TokenLanes);

  assign target_free = run_active_q && !stopping_q && plan_q[Target] == PlanIdle
      && !busy_q[Target] && !abort_q[Target] && !parked_q[Target] && commit_q == CommitIdle;
  assign draft_free = run_active_q && !stopping_q && plan_q[Draft] == PlanIdle
      && !busy_q[Draft] && !abort_q[Draft] && !parked_q[Draft] && sequential
      && bank_valid_i[Draft] && commit_q == CommitIdle;

  // A sequential target waits for the draft's k tokens unless the draft cannot run
  assign verify = sequential && draft_usable;
  assign target_read = target_free && !prompt_done_q;
  assign target_launch = target_free && prompt_done_q && (!verify || drafts_ready);

  // A new draft round waits for the target to go idle, so it drafts from a settled commit
  assign draft_read = draft_free && draft_behind;
  assign draft_launch = draft_free && !draft_behind && prompt_done_q && !busy_q[Target]
      && (!round_active_q || draft_count_q < round_depth_q);

  // Step parameters
  always_comb begin
    target_step = '0;
    target_info = '0;
    if (!prompt_done_q) begin
      target_step.tokens = prompt_count;
      target_step.position = committed_q;
      target_info.kind = StepPrompt;
      target_info.last_prompt = prompt_last;
      target_info.finish = prompt_last ? run_cfg_i.prompt_len : committed_q + pos_t'(TokenLanes);
    end else begin
      target_step.position = committed_q;
      target_step.token_ids[0] = last_token_q;
      target_info.kind = StepDecode;
      if (verify) begin
        target_step.tokens = 4'(round_depth_q) + 4'd1;
        target_info.depth  = round_depth_q;
        for (int lane = 1; lane < TokenLanes; lane++) begin
          if (lane <= int'(round_depth_q)) begin
            target_step.token_ids[lane] = draft_tokens_q[lane-1];
          end
        end
      end else begin
        target_step.tokens = 4'd1;
      end
    end

    draft_step = '0;
    draft_info = '0;
    if (draft_behind) begin
      draft_step.tokens = catch_up_count;
      draft_step.position = draft_length_q;
      draft_info.kind = StepCatchUp;
      draft_info.finish = catch_up_last ? draft_limit : draft_length_q + pos_t'(TokenLanes);
    end else begin
      draft_step.tokens = 4'd1;
      draft_step.position = committed_q + pos_t'(draft_count_q);
      draft_step.token_ids[0] = draft_count_q == '0 || !round_active_q ? last_token_q
          : draft_tokens_q[draft_count_q-DepthW'(1)];
      draft_info.kind = StepDraft;
      draft_info.finish = committed_q + pos_t'(draft_count_q) + pos_t'(1);
    end
  end

  // History arbitration: the commit write first, then the target's reads
  always_comb begin
    hist_op_valid = 1'b0;
    hist_client   = ClientCommit;
    hist_op_write = 1'b0;
    hist_op_index = '0;
    hist_op_count = '0;
    hist_op_data  = '0;
    if (commit_q == CommitWrite) begin
      hist_op_valid = 1'b1;
      hist_client   = ClientCommit;
      hist_op_write = 1'b1;
      hist_op_index = record_q.entry;
      hist_op_count = record_q.count;
      for (int lane = 0; lane < TokenLanes; lane++) begin
        hist_op_data[lane] = 32'(record_q.tokens[lane]);
      end
    end else if (plan_q[Target] == PlanRead && !plan_sent_q[Target]) begin
      hist_op_valid = 1'b1;
      hist_client   = ClientTarget;
      hist_op_index = plan_step_q[Target].position;
      hist_op_count = plan_step_q[Target].tokens;
    end else if (plan_q[Draft] == PlanRead && !plan_sent_q[Draft]) begin
      hist_op_valid = 1'b1;
      hist_client   = ClientDraft;
      hist_op_index = plan_step_q[Draft].position;
      hist_op_count = plan_step_q[Draft].tokens;
    end
  end

  // Launch port: the choice is held while a launch waits
  ctx_t select;
  logic launch_accept;

  assign select = hold_q ? select_q : (plan_q[Target] == PlanLaunch ? ctx_t'(Target) : ctx_t'(Draft));
  assign launch_valid_o = plan_q[select] == PlanLaunch;
  assign launch_o.ctx = select;
  assign launch_o.step = plan_step_q[select];
  assign launch_accept = launch_valid_o && launch_ready_i;

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      argmax_clear[ctx] = launch_accept && select == ctx_t'(ctx);
    end
  end

  // Retirement
  logic [NumCtx-1:0] retire;

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      retire[ctx] = end_valid_i && end_ctx_i == ctx_t'(ctx) && busy_q[ctx] && !fault_abort_i[ctx];
    end
  end

  // Relaunch after an abort: the step that was in flight never committed, so when it is still
  // the step the planner would choose it goes out again with its token ids, without a history
  // read, which keeps the restart within its cycle budget.
  logic [NumCtx-1:0] relaunch_ok;

  // Only steps whose inputs come from the history need this, because every other step takes
  // its token ids from registers and is planned again at once.
  function automatic logic same_step(step_info_t held_info, step_info_t info, pos_t held_position,
                                     pos_t position, pos_t held_floor, pos_t floor,
                                     logic [3:0] held_tokens, logic [3:0] tokens);
    return (info.kind == StepPrompt || info.kind == StepCatchUp) && held_info == info
        && held_position == position && held_floor == floor && held_tokens == tokens;
  endfunction

  assign relaunch_ok[Target] = relaunch_held_q[Target] && run_active_q && !stopping_q
      && commit_q == CommitIdle
      && same_step(
      run_info_q[Target],
      target_info,
      run_step_q[Target].position,
      target_step.position,
      run_step_q[Target].floor,
      target_step.floor,
      run_step_q[Target].tokens,
      target_step.tokens
  );
  assign relaunch_ok[Draft] = relaunch_held_q[Draft] && run_active_q && !stopping_q
      && sequential && bank_valid_i[Draft] && !draft_stale_q && commit_q == CommitIdle
      && same_step(
      run_info_q[Draft],
      draft_info,
      run_step_q[Draft].position,
      draft_step.position,
      run_step_q[Draft].floor,
      draft_step.floor,
      run_step_q[Draft].tokens,
      draft_step.tokens
  );

  // Next state
  logic quiet;
  logic start_ok;

  assign start_ok = run_start_i && !run_active_q && bank_valid_i[Target]
      && (run_cfg_i.mode == ModeTargetOnly || bank_valid_i[Draft]);

  always_comb begin
    run_active_d = run_active_q;
    stopping_d = stopping_q;
    prompt_done_d = prompt_done_q;
    committed_d = committed_q;
    generated_d = generated_q;
    last_token_d = last_token_q;
    draft_length_d = draft_length_q;
    draft_count_d = draft_count_q;
    round_active_d = round_active_q;
    round_depth_d = round_depth_q;
    draft_tokens_d = draft_tokens_q;
    draft_stale_d = draft_stale_q;
    plan_d = plan_q;
    plan_sent_d = plan_sent_q;
    plan_drop_d = plan_drop_q;
    plan_info_d = plan_info_q;
    plan_step_d = plan_step_q;
    busy_d = busy_q;
    run_info_d = run_info_q;
    run_step_d = run_step_q;
    abort_d = abort_q;
    relaunch_held_d = relaunch_held_q;
    parked_d = parked_q;
    results_d = results_q;
    commit_d = commit_q;
    record_d = record_q;
    client_d = client_q;
    select_d = select;
    hold_d = launch_valid_o && !launch_ready_i;
    run_done_d = 1'b0;
    token_commit_d = 1'b0;
    parked_event_d = '0;
    accepted_d = '0;
    rejected_d = '0;
    commit_start = 1'b0;

    // Plans
    if (target_read || target_launch) begin
      plan_d[Target] = target_read ? PlanRead : PlanLaunch;
      plan_sent_d[Target] = 1'b0;
      plan_drop_d[Target] = 1'b0;
      plan_step_d[Target] = target_step;
      plan_info_d[Target] = target_info;
    end
    if (draft_read || draft_launch) begin
      plan_d[Draft] = draft_read ? PlanRead : PlanLaunch;
      plan_sent_d[Draft] = 1'b0;
      plan_drop_d[Draft] = 1'b0;
      plan_step_d[Draft] = draft_step;
      plan_info_d[Draft] = draft_info;
      draft_stale_d = 1'b0;
      if (draft_launch && !round_active_q) begin
        round_active_d = 1'b1;
        round_depth_d  = run_cfg_i.depth == '0 ? DepthW'(1) : run_cfg_i.depth;
      end
    end

    // History
    if (hist_op_valid && hist_op_ready) begin
      client_d = hist_client;
      case (hist_client)
        ClientTarget: plan_sent_d[Target] = 1'b1;
        ClientDraft: plan_sent_d[Draft] = 1'b1;
        default: commit_d = CommitWait;
      endcase
    end

    // A failed read is planned again from scratch
    if (hist_done && client_q != ClientCommit) begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (client_q == (ctx == Target ? ClientTarget : ClientDraft)) begin
          if (hist_error || plan_drop_q[ctx]) begin
            plan_d[ctx] = PlanIdle;
          end else begin
            plan_d[ctx] = PlanLaunch;
            for (int lane = 0; lane < TokenLanes; lane++) begin
              plan_step_d[ctx].token_ids[lane] = 4'(lane) < plan_step_q[ctx].tokens
                  ? hist_data[lane][TokenW-1:0] : '0;
            end
          end
        end
      end
    end

    // Launch
    if (launch_accept) begin
      plan_d[select] = PlanIdle;
      busy_d[select] = 1'b1;
      run_info_d[select] = plan_info_q[select];
      run_step_d[select] = plan_step_q[select];
      results_d[select] = '0;
    end

    // Argmax results
    if (result_valid) begin
      results_d[result_ctx] = result_tokens;
    end

    // Target retirement
    if (retire[Target]) begin
      busy_d[Target] = 1'b0;
      if (run_info_q[Target].kind == StepPrompt && !run_info_q[Target].last_prompt) begin
        committed_d = run_info_q[Target].finish;
      end else begin
        commit_d = CommitVerify;
        commit_start = 1'b1;
      end
    end

    // Draft retirement
    if (retire[Draft]) begin
      busy_d[Draft] = 1'b0;
      if (!draft_stale_q) begin
        draft_length_d = run_info_q[Draft].finish;
        if (run_info_q[Draft].kind == StepDraft) begin
          draft_tokens_d[draft_count_q] = results_q[Draft][0];
          draft_count_d = draft_count_q + DepthW'(1);
        end
      end
    end

    // Commit
    if (commit_q == CommitVerify && check_done) begin
      record_d.accepted = check_accepted;
      record_d.depth = run_info_q[Target].depth;
      record_d.count = check_count;
      record_d.tokens = check_tokens;
      record_d.entry = check_entry;
      record_d.committed = check_committed;
      record_d.generated = check_generated;
      record_d.last = check_last;
      record_d.stop = check_stop;
      if (check_count == '0) begin
        stopping_d = 1'b1;
        commit_d   = CommitIdle;
      end else begin
        commit_d = CommitWrite;
      end
    end

    // A failed write leaves the commit undone, and the target plans the same step again
    if (commit_q == CommitWait && hist_done) begin
      commit_d = CommitIdle;
      if (!hist_error) begin
        committed_d = record_q.committed;
        generated_d = record_q.generated;
        last_token_d = record_q.last;
        prompt_done_d = 1'b1;
        stopping_d = stopping_d || record_q.stop;
        token_commit_d = 1'b1;
        if (record_q.depth != '0) begin
          accepted_d = record_q.accepted;
          rejected_d = 4'(record_q.depth) - record_q.accepted;
        end

        // Draft tokens past the new commit are no longer trusted
        if (record_q.committed < draft_length_d) begin
          draft_length_d = record_q.committed;
        end
        draft_count_d  = '0;
        round_active_d = 1'b0;
        if ((plan_q[Draft] != PlanIdle && plan_info_q[Draft].kind == StepDraft)
            || (busy_q[Draft] && run_info_q[Draft].kind == StepDraft)) begin
          draft_stale_d = 1'b1;
        end
      end
    end

    // Fault aborts: forget the step in flight and wait for the squash
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (fault_abort_i[ctx]) begin
        abort_d[ctx] = 1'b1;
        relaunch_held_d[ctx] = busy_q[ctx] || relaunch_held_q[ctx];
        busy_d[ctx] = 1'b0;
        if (plan_q[ctx] == PlanLaunch || plan_d[ctx] == PlanLaunch) begin
          plan_d[ctx] = PlanIdle;
        end
        if (plan_d[ctx] == PlanRead) begin
          plan_drop_d[ctx] = 1'b1;
        end
      end
      // A squash done in the cycle of a new abort still belongs to the previous squash
      if (squash_done_i[ctx] && abort_q[ctx]) begin
        abort_d[ctx] = 1'b0;
        relaunch_held_d[ctx] = 1'b0;
        if (!retry_allowed_i[ctx]) begin
          parked_d[ctx] = 1'b1;
          parked_event_d[ctx] = 1'b1;
        end else if (relaunch_ok[ctx]) begin
          plan_d[ctx] = PlanLaunch;
          plan_sent_d[ctx] = 1'b0;
          plan_drop_d[ctx] = 1'b0;
          plan_step_d[ctx] = run_step_q[ctx];
          plan_info_d[ctx] = run_info_q[ctx];
        end
      end
    end
    if (fault_abort_i[Draft]) begin
      draft_count_d  = '0;
      round_active_d = 1'b0;
      if (draft_limit < draft_length_d) begin
        draft_length_d = draft_limit;
      end
    end

    // Run control
    if (run_stop_i && run_active_q) begin
      stopping_d = 1'b1;
    end
    if (run_active_q && stopping_q && quiet) begin
      run_active_d = 1'b0;
      run_done_d   = 1'b1;
    end
    if (start_ok) begin
      run_active_d = 1'b1;
      stopping_d = run_stop_i;
      prompt_done_d = 1'b0;
      committed_d = kv_seed_len_i[Target] < run_cfg_i.prompt_len ? kv_seed_len_i[Target]
          : run_cfg_i.prompt_len - pos_t'(1);
      generated_d = '0;
      draft_length_d = kv_seed_len_i[Draft];
      draft_count_d = '0;
      round_active_d = 1'b0;
      draft_stale_d = 1'b0;
      parked_d = '0;
    end
  end

  always_comb begin
    quiet = commit_q == CommitIdle;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (plan_q[ctx] != PlanIdle || busy_q[ctx] || abort_q[ctx]) begin
        quiet = 1'b0;
      end
    end
  end

  // State registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_active_q <= 1'b0;
      stopping_q <= 1'b0;
      prompt_done_q <= 1'b0;
      committed_q <= '0;
      generated_q <= '0;
      last_token_q <= '0;
      draft_length_q <= '0;
      draft_count_q <= '0;
      round_active_q <= 1'b0;
      round_depth_q <= DepthW'(1);
      draft_stale_q <= 1'b0;
      plan_q <= {NumCtx{PlanIdle}};
      plan_sent_q <= '0;
      plan_drop_q <= '0;
      busy_q <= '0;
      abort_q <= '0;
      relaunch_held_q <= '0;
      parked_q <= '0;
      commit_q <= CommitIdle;
      client_q <= ClientCommit;
      select_q <= '0;
      hold_q <= 1'b0;
      run_done_q <= 1'b0;
      token_commit_q <= 1'b0;
      parked_event_q <= '0;
      accepted_q <= '0;
      rejected_q <= '0;
    end else begin
      run_active_q <= run_active_d;
      stopping_q <= stopping_d;
      prompt_done_q <= prompt_done_d;
      committed_q <= committed_d;
      generated_q <= generated_d;
      last_token_q <= last_token_d;
      draft_length_q <= draft_length_d;
      draft_count_q <= draft_count_d;
      round_active_q <= round_active_d;
      round_depth_q <= round_depth_d;
      draft_stale_q <= draft_stale_d;
      plan_q <= plan_d;
      plan_sent_q <= plan_sent_d;
      plan_drop_q <= plan_drop_d;
      busy_q <= busy_d;
      abort_q <= abort_d;
      relaunch_held_q <= relaunch_held_d;
      parked_q <= parked_d;
      commit_q <= commit_d;
      client_q <= client_d;
      select_q <= select_d;
      hold_q <= hold_d;
      run_done_q <= run_done_d;
      token_commit_q <= token_commit_d;
      parked_event_q <= parked_event_d;
      accepted_q <= accepted_d;
      rejected_q <= rejected_d;
    end
  end

  // Step parameters, tokens and results are read only under the state above
  always_ff @(posedge clk_i) begin
    draft_tokens_q <= draft_tokens_d;
    plan_info_q <= plan_info_d;
    plan_step_q <= plan_step_d;
    run_info_q <= run_info_d;
    run_step_q <= run_step_d;
    results_q <= results_d;
    record_q <= record_d;
  end

  // Outputs
  assign squash_req_o = '0;
  assign squash_event_o = 1'b0;
  assign parked_o = parked_event_q;

  // Context states for the register port
  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (parked_q[ctx]) begin
        ctx_state_o[ctx] = CtxParked;
      end else if (abort_q[ctx]) begin
        ctx_state_o[ctx] = CtxFaulted;
      end else if (busy_q[ctx] || plan_q[ctx] != PlanIdle) begin
        ctx_state_o[ctx] = CtxRunning;
      end else begin
        ctx_state_o[ctx] = CtxIdle;
      end
    end
  end

  // A failed token-history write is a fault of the target, reported once
  logic hist_fault_q;
  ext_addr_t hist_fault_addr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_fault_q <= 1'b0;
      hist_fault_addr_q <= '0;
    end else begin
      hist_fault_q <= commit_q == CommitWait && hist_done && hist_error;
      hist_fault_addr_q <= run_cfg_i.hist_base
          + ExtAddrW'({record_q.entry & ~(32'hFFFF_FFFF << run_cfg_i.hist_size_log2), 2'b00});
    end
  end
  assign hist_fault_valid_o = hist_fault_q;
  assign hist_fault_addr_o = hist_fault_addr_q;
  assign run_active_o = run_active_q;
  assign run_done_o = run_done_q;
  assign committed_o = committed_q;
  assign generated_o = generated_q;
  assign kv_len_o[Target] = committed_q;
  assign kv_len_o[Draft] = draft_length_q;
  assign token_commit_o = token_commit_q;
  assign accepted_o = accepted_q;
  assign rejected_o = rejected_q;

  // Checks
  `FN_ASSERT(launch_hold_a,
             launch_valid_o && !launch_ready_i && !fault_abort_i[launch_o.ctx] |=> launch_valid_o)
  `FN_ASSERT(launch_stable_a,
             launch_valid_o && !launch_ready_i && !fault_abort_i[launch_o.ctx] |=> $stable(launch_o
                                                                                              ))
  `FN_ASSERT(
      launch_tokens_a,
      launch_valid_o |-> launch_o.step.tokens >= 4'd1 && launch_o.step.tokens <= 4'(TokenLanes))
  `FN_ASSERT(launch_only_when_idle_a, launch_valid_o |-> !busy_q[launch_o.ctx])
  `FN_ASSERT(draft_count_bound_a, draft_count_q <= round_depth_q)
  `FN_ASSERT(commit_only_target_idle_a, commit_q != CommitIdle |-> !busy_q[Target])
  `FN_ASSERT(commit_grows_a, token_commit_q |-> committed_q > $past(committed_q))
  `FN_ASSERT(
      one_hist_client_a,
      hist_done |-> client_q == ClientCommit ? commit_q == CommitWait : plan_q[client_q==ClientTarget?Target : Draft] == PlanRead)
  `FN_ASSERT_KNOWN(end_valid_known_a, end_valid_i)
  `FN_ASSERT_KNOWN(launch_ready_known_a, launch_ready_i)
  `FN_ASSERT_KNOWN(hist_rsp_valid_known_a, hist_rsp_valid_i)
  `FN_ASSERT_KNOWN(abort_known_a, {fault_abort_i, squash_done_i})

endmodule
