// Speculation controller: run control, step launches, verification and commits for both contexts.
// Each context plans its next step from committed state whenever it is idle, so a relaunch after
// a fault is an ordinary plan. The target runs prompt steps from the token history and then one
// decode step per commit, which verifies the k tokens the draft has drafted above Lt. In adaptive
// parallel mode the draft keeps drafting during the verify, and a commit that breaks its chain
// rolls it back and squashes its step in flight. A target step commits only after the history
// write of its new tokens is answered OKAY. In tree mode the draft builds a tree level by level
// and the target verifies it in one step, whose accepted nodes off the main chain stay pending
// until the next target step recomputes them.

`include "fn_assert.svh"

module fn_spec
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input run_cfg_t                    run_cfg_i,
    input logic                        run_start_i,
    input logic                        run_stop_i,
    input logic     [NumCtx-1:0][31:0] kv_seed_len_i,
    input logic     [NumCtx-1:0]       bank_valid_i,

    // Program loads of the draft and its KV capacity, for the window floor
    input logic       draft_load_start_i,
    input logic       draft_load_done_i,
    input logic       draft_load_error_i,
    input logic [3:0] draft_cap_log2_i,

    // Level steps of a tree in progress keep the running bank
    output logic [NumCtx-1:0] bank_hold_o,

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
    output logic hist_read_fault_valid_o,
    output fault_t hist_read_fault_o,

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

  // Run state
  logic run_active_d, run_active_q;
  logic stopping_d, stopping_q;
  logic prompt_done_d, prompt_done_q;
  pos_t committed_d, committed_q;
  logic [31:0] generated_d, generated_q;
  token_t last_token_d, last_token_q;
  pos_t kv_length_d, kv_length_q;
  logic [PendingW-1:0] pending_d, pending_q;
  token_t [MaxPending-1:0] pending_tokens_d, pending_tokens_q;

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
  logic [3:0] accepted_d, accepted_q;
  logic [3:0] rejected_d, rejected_q;

  // Contexts
  ctx_step_state_t [NumCtx-1:0] status;
  logic [NumCtx-1:0] read_request;
  logic [NumCtx-1:0] launch_taken;
  logic [NumCtx-1:0] retire;
  logic [NumCtx-1:0] drafting;
  step_t [NumCtx-1:0] plan_step;
  step_info_t [NumCtx-1:0] plan_info;
  logic [NumCtx-1:0] squash_to, withdraw_to, squash_req;
  step_info_t [NumCtx-1:0] run_info;
  step_t [NumCtx-1:0] run_step;
  token_t [NumCtx-1:0][TokenLanes-1:0] results;

  // Argmax and HANDOFF
  logic result_valid;
  ctx_t result_ctx;
  token_t [TokenLanes-1:0] result_tokens;
  token_t [TokenLanes-1:0][TreeMaxChildren-1:0] result_ranks;

  // The sampling settings change only while no run is active, like the ring settings below
  sample_cfg_t sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else begin
      sample_q <= run_cfg_i.sample;
    end
  end

  // Keys of the stochastic race, between the argmax's input and key stages
  logic race_in_valid, race_key_valid;
  argmax_upd_t race_in, race_key;
  pos_t race_entry;
  logic [TokenLanes-1:0] race_lanes;
  logic [TokenLanes-1:0][LaneOffsetW-1:0] race_offsets;
  logic [NumCtx-1:0] race_busy;

  fn_spec_race u_race (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sample_i    (sample_q),
      .beat_valid_i(race_in_valid),
      .beat_i      (race_in),
      .entry_i     (race_entry),
      .lanes_i     (race_lanes),
      .offsets_i   (race_offsets),
      .key_valid_o (race_key_valid),
      .key_o       (race_key),
      .busy_o      (race_busy)
  );

  fn_spec_argmax u_argmax (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .epoch_i          (epoch_i),
      .clear_i          (launch_taken),
      .sample_enable_i  (sample_q.enable),
      .launch_position_i(launch_o.step.position),
      .launch_tokens_i  (launch_o.step.tokens),
      .launch_region_i  (launch_o.step.region),
      .race_valid_o     (race_in_valid),
      .race_beat_o      (race_in),
      .race_entry_o     (race_entry),
      .race_lanes_o     (race_lanes),
      .race_offsets_o   (race_offsets),
      .race_valid_i     (race_key_valid),
      .race_key_i       (race_key),
      .race_busy_i      (race_busy),
      .argmax_valid_i   (argmax_valid_i),
      .argmax_i         (argmax_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd_i),
      .cpl_valid_o      (cpl_valid_o),
      .cpl_o            (cpl_o),
      .result_valid_o   (result_valid),
      .result_ctx_o     (result_ctx),
      .result_tokens_o  (result_tokens),
      .result_ranks_o   (result_ranks)
  );

  // The ring's base and size and the prompt length may change only while no run is active, so
  // registered copies serve the run from the cycle after START. START itself reads the port.
  // MAX_TOKENS is registered too, so a write of it reaches the commit path one cycle later.
  ext_addr_t hist_base_q;
  logic [4:0] hist_size_log2_q;
  pos_t prompt_len_q;
  logic [31:0] max_tokens_q;

  always_ff @(posedge clk_i) begin
    hist_base_q <= run_cfg_i.hist_base;
    hist_size_log2_q <= run_cfg_i.hist_size_log2;
    prompt_len_q <= run_cfg_i.prompt_len;
    max_tokens_q <= run_cfg_i.max_tokens;
  end

  // History client
  logic hist_op_valid, hist_op_ready, hist_op_write;
  logic [31:0] hist_op_index;
  logic [3:0] hist_op_count;
  logic [HistMaxEntries-1:0][31:0] hist_op_data;
  logic hist_done, hist_error;
  logic hist_decerr;
  ext_addr_t hist_error_addr;
  logic [HistMaxEntries-1:0][31:0] hist_data;
  token_t [TokenLanes-1:0] hist_tokens;
  client_e hist_client;

  fn_spec_hist u_hist (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .base_i           (hist_base_q),
      .size_log2_i      (hist_size_log2_q),
      .op_valid_i       (hist_op_valid),
      .op_ready_o       (hist_op_ready),
      .op_write_i       (hist_op_write),
      .op_index_i       (hist_op_index),
      .op_count_i       (hist_op_count),
      .op_data_i        (hist_op_data),
      .done_valid_o     (hist_done),
      .done_error_o     (hist_error),
      .done_decerr_o    (hist_decerr),
      .done_error_addr_o(hist_error_addr),
      .done_data_o      (hist_data),
      .hist_req_valid_o (hist_req_valid_o),
      .hist_req_ready_i (hist_req_ready_i),
      .hist_req_o       (hist_req_o),
      .hist_rsp_valid_i (hist_rsp_valid_i),
      .hist_rsp_i       (hist_rsp_i)
  );

  always_comb begin
    for (int lane = 0; lane < TokenLanes; lane++) begin
      hist_tokens[lane] = hist_data[lane][TokenW-1:0];
    end
  end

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
  pos_t check_kv_length;
  logic [PendingW-1:0] check_pending;
  token_t [MaxPending-1:0] check_pending_tokens;

  // Path walk of a tree verify, or of a chain verify behind pending tokens
  logic walk, walk_start, walk_done;
  logic [3:0] walk_accepted, walk_main;
  token_t [TokenLanes-1:0] walk_path;
  walk_shape_t tree_shape, walk_shape;

  assign walk = run_info[Target].tree || run_info[Target].pending != '0;
  assign walk_shape = run_info[Target].tree ? tree_shape : chain_shape(run_info[Target].depth);

  fn_spec_walk u_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (walk_start),
      .pending_i (run_info[Target].pending),
      .shape_i   (walk_shape),
      .step_ids_i(run_step[Target].token_ids),
      .results_i (results[Target]),
      .done_o    (walk_done),
      .accepted_o(walk_accepted),
      .main_o    (walk_main),
      .path_o    (walk_path)
  );

  fn_spec_commit u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (commit_start),
      .prompt_i        (run_info[Target].kind == StepPrompt),
      .position_i      (run_step[Target].position),
      .tokens_i        (run_step[Target].tokens),
      .depth_i         (run_info[Target].depth),
      .step_ids_i      (run_step[Target].token_ids),
      .results_i       (results[Target]),
      .max_tokens_i    (max_tokens_q),
      .generated_i     (generated_q),
      .eos_enable_i    (run_cfg_i.eos_enable),
      .eos_id_i        (run_cfg_i.eos_id),
      .walk_i          (walk),
      .root_i          (committed_q),
      .walk_accepted_i (walk_accepted),
      .walk_main_i     (walk_main),
      .walk_path_i     (walk_path),
      .done_o          (check_done),
      .accepted_o      (check_accepted),
      .count_o         (check_count),
      .tokens_o        (check_tokens),
      .entry_o         (check_entry),
      .committed_o     (check_committed),
      .generated_o     (check_generated),
      .last_o          (check_last),
      .stop_o          (check_stop),
      .kv_length_o     (check_kv_length),
      .pending_o       (check_pending),
      .pending_tokens_o(check_pending_tokens)
  );

  // Planners
  run_state_t run_state;
  draft_state_t draft_state;
  plan_req_t [NumCtx-1:0] plan;
  pos_t draft_limit;
  logic [AheadW-1:0] ahead;
  pos_t floor;
  logic floor_valid;
  pos_t switch_end;
  tree_plan_t tree_plan;
  logic window_covered;
  token_t [DraftSlots-1:0] window_tokens;
  logic commit_landing, commit_apply;

  assign commit_landing = commit_q == CommitWait && hist_done;
  assign commit_apply = commit_landing && !hist_error;

  assign run_state = '{
          active: run_active_q,
          stopping: stopping_q,
          prompt_done: prompt_done_q,
          committed: committed_q,
          last_token: last_token_q,
          kv_length: kv_length_q,
          pending: pending_q,
          pending_tokens: pending_tokens_q
      };

  fn_spec_plan u_plan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mode_i          (run_cfg_i.mode),
      .prompt_len_i    (prompt_len_q),
      .bank_valid_i    (bank_valid_i),
      .draft_cap_log2_i(draft_cap_log2_i),
      .run_i           (run_state),
      .draft_i         (draft_state),
      .commit_idle_i   (commit_q == CommitIdle),
      .commit_landing_i(commit_landing),
      .status_i        (status),
      .window_covered_i(window_covered),
      .window_tokens_i (window_tokens),
      .tree_i          (tree_plan),
      .plan_o          (plan),
      .draft_limit_o   (draft_limit),
      .ahead_o         (ahead),
      .floor_o         (floor),
      .floor_valid_o   (floor_valid),
      .switch_end_o    (switch_end)
  );

  // Run control
  logic quiet;
  logic start_ok;

  assign start_ok = run_start_i && !run_active_q && bank_valid_i[Target]
      && (run_cfg_i.mode == ModeTargetOnly || bank_valid_i[Draft]);

  // Step tracking of each context
  logic [NumCtx-1:0] read_fault;
  logic window_fault;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
    fn_spec_ctx u_ctx (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .plan_i         (plan[ctx]),
        .start_i        (start_ok),
        .read_request_o (read_request[ctx]),
        .read_issued_i  (hist_op_valid && hist_op_ready && hist_client == read_client(ctx)),
        .read_done_i    (hist_done && client_q == read_client(ctx)),
        .read_error_i   (hist_error),
        .read_tokens_i  (hist_tokens),
        .read_fault_o   (read_fault[ctx]),
        .launch_accept_i(launch_taken[ctx]),
        .result_valid_i (result_valid && result_ctx == ctx_t'(ctx)),
        .result_tokens_i(result_tokens),
        .end_i          (end_valid_i && end_ctx_i == ctx_t'(ctx)),
        .retire_o       (retire[ctx]),
        .squash_i       (squash_to[ctx]),
        .withdraw_i     (withdraw_to[ctx]),
        .squash_req_o   (squash_req[ctx]),
        .fault_abort_i  (fault_abort_i[ctx]),
        .squash_done_i  (squash_done_i[ctx]),
        .retry_allowed_i(retry_allowed_i[ctx]),
        .parked_o       (parked_o[ctx]),
        .status_o       (status[ctx]),
        .state_o        (ctx_state_o[ctx]),
        .drafting_o     (drafting[ctx]),
        .plan_step_o    (plan_step[ctx]),
        .plan_info_o    (plan_info[ctx]),
        .run_info_o     (run_info[ctx]),
        .run_step_o     (run_step[ctx]),
        .results_o      (results[ctx])
    );
  end

  // History window of a draft program switch
  logic window_request, window_busy;
  pos_t window_index;
  logic [3:0] window_count;
  pos_t history_end;

  // After the prompt the history holds c at entry Lt too
  assign history_end = prompt_done_q ? committed_q + pos_t'(1) : prompt_len_q;

  fn_spec_window u_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_ok),
      .active_i        (run_active_q && !stopping_q),
      .parked_i        (status[Draft].parked),
      .abort_i         (fault_abort_i[Draft]),
      .squash_done_i   (squash_done_i[Draft]),
      .load_start_i    (draft_load_start_i),
      .load_done_i     (draft_load_done_i),
      .switch_pending_i(draft_state.switch_pending),
      .floor_i         (floor),
      .floor_valid_i   (floor_valid),
      .history_end_i   (history_end),
      .switch_end_i    (switch_end),
      .commit_i        (commit_apply),
      .commit_entry_i  (record_q.entry),
      .commit_count_i  (record_q.count),
      .commit_tokens_i (record_q.tokens),
      .read_request_o  (window_request),
      .read_index_o    (window_index),
      .read_count_o    (window_count),
      .read_issued_i   (hist_op_valid && hist_op_ready && hist_client == ClientWindow),
      .read_done_i     (hist_done && client_q == ClientWindow),
      .read_error_i    (hist_error),
      .read_tokens_i   (hist_tokens),
      .read_fault_o    (window_fault),
      .busy_o          (window_busy),
      .covered_o       (window_covered),
      .tokens_o        (window_tokens)
  );

  // History arbitration: the commit write first, then the target's reads, the draft's and the
  // window's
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
    end else if (read_request[Target]) begin
      hist_op_valid = 1'b1;
      hist_client   = ClientTarget;
      hist_op_index = plan_step[Target].position;
      hist_op_count = plan_step[Target].tokens;
    end else if (read_request[Draft]) begin
      hist_op_valid = 1'b1;
      hist_client   = ClientDraft;
      hist_op_index = plan_step[Draft].position;
      hist_op_count = plan_step[Draft].tokens;
    end else if (window_request) begin
      hist_op_valid = 1'b1;
      hist_client   = ClientWindow;
      hist_op_index = window_index;
      hist_op_count = window_count;
    end
  end

  // Launch port: the choice is held while a launch waits
  ctx_t select;
  logic launch_accept;

  assign select = hold_q ? select_q
      : (status[Target].plan == PlanLaunch ? ctx_t'(Target) : ctx_t'(Draft));
  assign launch_valid_o = status[select].plan == PlanLaunch;
  assign launch_o.ctx = select;
  assign launch_o.step = plan_step[select];
  assign launch_accept = launch_valid_o && launch_ready_i;

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      launch_taken[ctx] = launch_accept && select == ctx_t'(ctx);
    end
  end

  // Draft chain, with its rollback at a commit
  assign squash_to[Target]   = 1'b0;
  assign withdraw_to[Target] = 1'b0;

  // Draft seed, clamped as the target's below
  pos_t draft_seed;

  assign draft_seed = kv_seed_len_i[Draft] < run_cfg_i.prompt_len ? kv_seed_len_i[Draft]
      : run_cfg_i.prompt_len - pos_t'(1);

  // Only the level steps of a tree from level 1 on keep the running bank. The level-0 step starts
  // the tree and takes a program that waits for the draft's next launch.
  logic level_hold;
  logic unplanned_switch;

  assign level_hold = plan_info[Draft].tree && plan_info[Draft].level != '0;

  fn_spec_draft u_draft (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_ok),
      .seed_length_i     (draft_seed),
      .depth_i           (run_cfg_i.depth),
      .pending_i         (pending_q),
      .draft_load_start_i(draft_load_start_i),
      .draft_load_done_i (draft_load_done_i),
      .draft_load_error_i(draft_load_error_i),
      .plan_read_i       (plan[Draft].read),
      .plan_launch_i     (plan[Draft].launch),
      .plan_kind_i       (plan[Draft].info.kind),
      .plan_tree_i       (plan[Draft].info.tree),
      .ahead_i           (ahead),
      .launch_i          (launch_taken[Draft]),
      .launch_switch_i   (plan_info[Draft].switch_bank),
      .bank_hold_i       (level_hold),
      .launch_position_i (plan_step[Draft].position),
      .launch_floor_i    (plan_step[Draft].floor),
      .floor_i           (floor),
      .floor_valid_i     (floor_valid),
      .retire_i          (retire[Draft]),
      .run_kind_i        (run_info[Draft].kind),
      .run_tree_i        (run_info[Draft].tree),
      .run_level_step_i  (run_info[Draft].tree && run_info[Draft].level != '0),
      .run_position_i    (run_step[Draft].position),
      .run_finish_i      (run_info[Draft].finish),
      .result_i          (results[Draft][0]),
      .drafting_i        (drafting[Draft]),
      .record_i          (record_q),
      .status_i          (status[Draft]),
      .fault_abort_i     (fault_abort_i),
      .commit_apply_i    (commit_apply),
      .limit_i           (draft_limit),
      .draft_o           (draft_state),
      .squash_o          (squash_to[Draft]),
      .withdraw_o        (withdraw_to[Draft]),
      .unplanned_switch_o(unplanned_switch)
  );

  // Tree of tree mode
  fn_spec_tree u_tree (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_ok),
      .shape_i       (run_cfg_i.tree_shape),
      .run_i         (run_state),
      .draft_floor_i (draft_state.floor),
      .begin_i       (plan[Draft].read && plan[Draft].info.tree),
      .begin_tokens_i(plan[Draft].step.tokens),
      .switch_i      (unplanned_switch),
      .level_plan_i  (plan[Draft].launch && plan[Draft].info.tree),
      .draft_status_i(status[Draft]),
      .abort_i       (fault_abort_i[Draft]),
      .retire_i      (retire[Draft]),
      .run_info_i    (run_info[Draft]),
      .result_valid_i(result_valid && result_ctx == ctx_t'(Draft)),
      .ranks_i       (result_ranks),
      .commit_apply_i(commit_apply),
      .commit_tree_i (record_q.tree),
      .plan_o        (tree_plan),
      .shape_o       (tree_shape)
  );

  assign bank_hold_o[Target] = 1'b0;
  assign bank_hold_o[Draft]  = level_hold;

  // Next state
  always_comb begin
    run_active_d = run_active_q;
    stopping_d = stopping_q;
    prompt_done_d = prompt_done_q;
    committed_d = committed_q;
    generated_d = generated_q;
    last_token_d = last_token_q;
    kv_length_d = kv_length_q;
    pending_d = pending_q;
    pending_tokens_d = pending_tokens_q;
    commit_d = commit_q;
    record_d = record_q;
    client_d = client_q;
    select_d = select;
    hold_d = launch_valid_o && !launch_ready_i;
    run_done_d = 1'b0;
    token_commit_d = 1'b0;
    accepted_d = '0;
    rejected_d = '0;
    commit_start = 1'b0;
    walk_start = 1'b0;

    // History
    if (hist_op_valid && hist_op_ready) begin
      client_d = hist_client;
      if (hist_client == ClientCommit) begin
        commit_d = CommitWait;
      end
    end

    // Target retirement
    if (retire[Target]) begin
      if (run_info[Target].kind == StepPrompt && !run_info[Target].last_prompt) begin
        committed_d = run_info[Target].finish;
        kv_length_d = run_info[Target].finish;
      end else begin
        commit_d = CommitVerify;
        commit_start = !walk;
        walk_start = walk;
      end
    end
    if (walk_done) begin
      commit_start = 1'b1;
    end

    // Commit
    if (commit_q == CommitVerify && check_done) begin
      record_d.accepted = check_accepted;
      record_d.parallel = run_info[Target].parallel;
      record_d.full = check_accepted == 4'(run_info[Target].depth)
          && check_count == check_accepted + 4'd1;
      record_d.depth = run_info[Target].depth;
      record_d.count = check_count;
      record_d.tokens = check_tokens;
      record_d.entry = check_entry;
      record_d.committed = check_committed;
      record_d.generated = check_generated;
      record_d.last = check_last;
      record_d.stop = check_stop;
      record_d.tree = run_info[Target].tree;
      record_d.kv_length = check_kv_length;
      record_d.pending = check_pending;
      record_d.pending_tokens = check_pending_tokens;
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
        kv_length_d = record_q.kv_length;
        pending_d = record_q.pending;
        pending_tokens_d = record_q.pending_tokens;
        generated_d = record_q.generated;
        last_token_d = record_q.last;
        prompt_done_d = 1'b1;
        stopping_d = stopping_d || record_q.stop;
        token_commit_d = 1'b1;
        if (record_q.depth != '0) begin
          accepted_d = record_q.accepted;
          rejected_d = 4'(record_q.depth) - record_q.accepted;
        end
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
      kv_length_d = committed_d;
      pending_d = '0;
      generated_d = '0;
    end
  end

  always_comb begin
    quiet = commit_q == CommitIdle && !window_busy;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (status[ctx].plan != PlanIdle || status[ctx].busy || status[ctx].aborted
          || status[ctx].squashing) begin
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
      kv_length_q <= '0;
      pending_q <= '0;
      commit_q <= CommitIdle;
      client_q <= ClientCommit;
      select_q <= '0;
      hold_q <= 1'b0;
      run_done_q <= 1'b0;
      token_commit_q <= 1'b0;
      accepted_q <= '0;
      rejected_q <= '0;
    end else begin
      run_active_q <= run_active_d;
      stopping_q <= stopping_d;
      prompt_done_q <= prompt_done_d;
      committed_q <= committed_d;
      generated_q <= generated_d;
      last_token_q <= last_token_d;
      kv_length_q <= kv_length_d;
      pending_q <= pending_d;
      commit_q <= commit_d;
      client_q <= client_d;
      select_q <= select_d;
      hold_q <= hold_d;
      run_done_q <= run_done_d;
      token_commit_q <= token_commit_d;
      accepted_q <= accepted_d;
      rejected_q <= rejected_d;
    end
  end

  // The commit record and the pending tokens are read only under the state above
  always_ff @(posedge clk_i) begin
    record_q <= record_d;
    pending_tokens_q <= pending_tokens_d;
  end

  // Outputs. A squash is only requested for a step launched in the current epoch, because any
  // abort of the context reaches the controller in the cycle the scheduler takes it.
  assign squash_req_o   = squash_req;
  assign squash_event_o = squash_req[Draft];

  // A failed token-history write is a fault of the target, reported once
  logic hist_fault_q;
  ext_addr_t hist_fault_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_fault_q <= 1'b0;
      hist_fault_addr_q <= '0;
    end else begin
      hist_fault_q <= commit_q == CommitWait && hist_done && hist_error;
      hist_fault_addr_q <= hist_error_addr;
    end
  end
  assign hist_fault_valid_o = hist_fault_q;
  assign hist_fault_addr_o  = hist_fault_addr_q;

  // A token-history read that failed once too often faults its reader, the window's the draft
  logic   hist_read_fault_q;
  fault_t hist_read_record_q;
  ctx_t   read_fault_ctx;

  assign read_fault_ctx = read_fault[Target] ? ctx_t'(Target) : ctx_t'(Draft);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_read_fault_q <= 1'b0;
    end else begin
      hist_read_fault_q <= |read_fault || window_fault;
    end
  end

  always_ff @(posedge clk_i) begin
    hist_read_record_q <= '{
        ctx: read_fault_ctx,
        epoch: epoch_i[read_fault_ctx],
        cause: hist_decerr ? FaultAxiDecerr : FaultAxiSlverr,
        addr: hist_error_addr
    };
  end

  assign hist_read_fault_valid_o = hist_read_fault_q;
  assign hist_read_fault_o = hist_read_record_q;
  assign run_active_o = run_active_q;
  assign run_done_o = run_done_q;
  assign committed_o = kv_length_q;
  assign generated_o = generated_q;
  assign kv_len_o[Target] = kv_length_q;
  assign kv_len_o[Draft] = draft_state.length;
  assign token_commit_o = token_commit_q;
  assign accepted_o = accepted_q;
  assign rejected_o = rejected_q;

  // Checks
  logic launch_kept;
  logic level_launch;

  assign level_launch = launch_taken[Draft] && plan_info[Draft].tree
      && plan_info[Draft].level != '0;

  assign launch_kept = !fault_abort_i[launch_o.ctx] && !squash_to[launch_o.ctx]
      && !withdraw_to[launch_o.ctx];

  `FN_ASSERT(launch_hold_a, launch_valid_o && !launch_ready_i && launch_kept |=> launch_valid_o)
  `FN_ASSERT(launch_stable_a, launch_valid_o && !launch_ready_i && launch_kept |=> $stable(launch_o
                                                                                              ))
  `FN_ASSERT(
      launch_tokens_a,
      launch_valid_o |-> launch_o.step.tokens >= 4'd1 && launch_o.step.tokens <= 4'(TokenLanes))
  `FN_ASSERT(launch_only_when_idle_a, launch_valid_o |-> !status[launch_o.ctx].busy)
  `FN_ASSERT(floor_below_length_a, run_active_q |-> draft_state.floor <= draft_state.length)
  `FN_ASSERT(level_step_held_a, level_launch |-> bank_hold_o[Draft] && tree_plan.active)
  `FN_ASSERT(tree_start_not_held_a, launch_taken[Draft] && !level_launch |-> !bank_hold_o[Draft])
  `FN_ASSERT(seeds_below_prompt_a,
             $past(start_ok) |-> committed_q < prompt_len_q && draft_state.length < prompt_len_q)
  `FN_ASSERT(squash_only_parallel_commit_a, squash_req_o[Draft] |-> $past(record_q.parallel))
  `FN_ASSERT(target_never_squashed_a, !squash_req_o[Target])
  `FN_ASSERT(commit_only_target_idle_a, commit_q != CommitIdle |-> !status[Target].busy)
  `FN_ASSERT(commit_grows_a, token_commit_q |-> committed_q > $past(committed_q))
  `FN_ASSERT(target_never_drafts_a, !drafting[Target])
  `FN_ASSERT(commit_hist_client_a, hist_done && client_q == ClientCommit |-> commit_q == CommitWait)
  `FN_ASSERT(target_hist_client_a,
             hist_done && client_q == ClientTarget |-> status[Target].plan == PlanRead)
  `FN_ASSERT(draft_hist_client_a,
             hist_done && client_q == ClientDraft |-> status[Draft].plan == PlanRead)
  `FN_ASSERT_KNOWN(end_valid_known_a, end_valid_i)
  `FN_ASSERT_KNOWN(launch_ready_known_a, launch_ready_i)
  `FN_ASSERT_KNOWN(hist_rsp_valid_known_a, hist_rsp_valid_i)
  `FN_ASSERT_ONEHOT0(read_fault_one_a, {read_fault, window_fault})
  `FN_ASSERT_KNOWN(abort_known_a, {fault_abort_i, squash_done_i})

endmodule
