// Step tracking of one context of the speculation controller. A planned step waits here for its
// history read and then for the launch port, and is held from the launch until its END retires
// it, together with the argmax results. A fault abort forgets the step and gives up a read not
// yet issued, and the squash done that follows either plans it again or parks the context until
// the next START. A squash of a wrong draft step forgets it too and asks the scheduler to stop
// it, and then waits for the squash done or for the END of a step that had already finished. A
// history read that fails is planned again up to HistReadRetries times in a row for the same
// step, and the next failure raises a read fault and keeps the context from planning until the
// abort it causes.

`include "fn_assert.svh"

module fn_spec_ctx
  import fn_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input plan_req_t plan_i,
    input logic      start_i,

    // History read
    output logic                    read_request_o,
    input  logic                    read_issued_i,
    input  logic                    read_done_i,
    input  logic                    read_error_i,
    input  token_t [TokenLanes-1:0] read_tokens_i,
    output logic                    read_fault_o,

    // Launch and retire
    input  logic                    launch_accept_i,
    input  logic                    result_valid_i,
    input  token_t [TokenLanes-1:0] result_tokens_i,
    input  logic                    end_i,
    output logic                    retire_o,

    // Squash of a wrong step, and faults
    input  logic squash_i,
    input  logic withdraw_i,
    output logic squash_req_o,
    input  logic fault_abort_i,
    input  logic squash_done_i,
    input  logic retry_allowed_i,
    output logic parked_o,

    output ctx_step_state_t                  status_o,
    output ctx_state_e                       state_o,
    output logic                             drafting_o,
    output step_t                            plan_step_o,
    output step_info_t                       plan_info_o,
    output step_info_t                       run_info_o,
    output step_t                            run_step_o,
    output token_t          [TokenLanes-1:0] results_o
);

  plan_e plan_d, plan_q;
  logic sent_d, sent_q;
  logic drop_d, drop_q;
  step_info_t plan_info_d, plan_info_q;
  step_t plan_step_d, plan_step_q;
  logic busy_d, busy_q;
  step_info_t run_info_d, run_info_q;
  step_t run_step_d, run_step_q;
  logic abort_d, abort_q;
  logic squash_d, squash_q;
  logic squash_req_d, squash_req_q;
  logic relaunch_held_d, relaunch_held_q;
  logic parked_d, parked_q;
  logic parked_event_d, parked_event_q;
  token_t [TokenLanes-1:0] results_d, results_q;
  logic [HistRetryW-1:0] read_errors_d, read_errors_q;
  logic read_held_d, read_held_q;
  logic read_failed;

  assign retire_o = end_i && busy_q && !fault_abort_i;

  // Failed history reads in a row. An abort in the cycle of the answer takes the step anyway.
  assign read_failed = read_done_i && read_error_i && !drop_q;
  assign read_fault_o = read_failed && read_errors_q == HistRetryW'(HistReadRetries)
      && !fault_abort_i;

  // Relaunch after an abort: the step that was in flight never committed, so when it is still
  // the step the planner would choose it goes out again with its token ids, without a history
  // read, which keeps the restart within its cycle budget. Only steps whose inputs come from
  // the history need this, because every other step takes its token ids from registers and is
  // planned again at once.
  logic relaunch_ok;

  assign relaunch_ok = relaunch_held_q && plan_i.relaunch_allowed
      && (plan_i.info.kind == StepPrompt || plan_i.info.kind == StepCatchUp)
      && run_info_q == plan_i.info && run_step_q.position == plan_i.step.position
      && run_step_q.floor == plan_i.step.floor && run_step_q.tokens == plan_i.step.tokens;

  // Next state
  always_comb begin
    plan_d = plan_q;
    sent_d = sent_q;
    drop_d = drop_q;
    plan_info_d = plan_info_q;
    plan_step_d = plan_step_q;
    busy_d = busy_q;
    run_info_d = run_info_q;
    run_step_d = run_step_q;
    abort_d = abort_q;
    squash_d = squash_q;
    squash_req_d = 1'b0;
    relaunch_held_d = relaunch_held_q;
    parked_d = parked_q;
    parked_event_d = 1'b0;
    results_d = results_q;
    read_errors_d = read_errors_q;
    read_held_d = read_held_q;

    // Plan
    if (plan_i.read || plan_i.launch) begin
      plan_d = plan_i.read ? PlanRead : PlanLaunch;
      sent_d = 1'b0;
      drop_d = 1'b0;
      plan_step_d = plan_i.step;
      plan_info_d = plan_i.info;
    end

    // History read
    if (read_issued_i) begin
      sent_d = 1'b1;
    end

    // A failed read is planned again from scratch, until it has failed too often
    if (read_done_i && !drop_q) begin
      read_errors_d = read_failed ? read_errors_q + HistRetryW'(1) : '0;
    end
    if (read_fault_o) begin
      read_errors_d = '0;
      read_held_d   = 1'b1;
    end
    if (fault_abort_i || squash_i || squash_done_i || start_i) begin
      read_errors_d = '0;
      read_held_d   = 1'b0;
    end

    // A launch ends the row, because the next read is for another step. A lost level-0 read
    // followed by a mode change is the usual case.
    if (launch_accept_i) begin
      read_errors_d = '0;
    end

    if (read_done_i) begin
      if (read_error_i || drop_q) begin
        plan_d = PlanIdle;
      end else begin
        plan_d = PlanLaunch;
        for (int lane = 0; lane < TokenLanes; lane++) begin
          plan_step_d.token_ids[lane] = 4'(lane) < plan_step_q.tokens ? read_tokens_i[lane] : '0;
        end
      end
    end

    // Launch
    if (launch_accept_i) begin
      plan_d = PlanIdle;
      busy_d = 1'b1;
      run_info_d = plan_info_q;
      run_step_d = plan_step_q;
      results_d = '0;
    end

    // Argmax results
    if (result_valid_i) begin
      results_d = result_tokens_i;
    end

    // Retirement
    if (retire_o) begin
      busy_d = 1'b0;
    end

    // Fault abort: forget the step in flight and wait for the squash
    if (fault_abort_i) begin
      abort_d = 1'b1;
      relaunch_held_d = busy_q || relaunch_held_q;
      busy_d = 1'b0;
      if (plan_q == PlanLaunch || plan_d == PlanLaunch) begin
        plan_d = PlanIdle;
      end

      // A read still waiting for the port is given up, because the squash done may park us
      // before the port is free
      if (plan_d == PlanRead) begin
        if (sent_d) begin
          drop_d = 1'b1;
        end else begin
          plan_d = PlanIdle;
        end
      end
    end

    // A wrong step is forgotten once launched, and withdrawn before. The scheduler drops the
    // request if the step has already ended, and the END then stands for the squash done.
    if (squash_i) begin
      if ((busy_q && !end_i) || launch_accept_i) begin
        busy_d = 1'b0;
        relaunch_held_d = 1'b0;
        if (!fault_abort_i) begin
          squash_d = 1'b1;
          squash_req_d = 1'b1;
        end
      end else if (plan_q == PlanLaunch) begin
        plan_d = PlanIdle;
      end
    end
    if (withdraw_i && plan_q == PlanLaunch && !launch_accept_i) begin
      plan_d = PlanIdle;
    end

    // Only the level-0 step of a tree reads the history as a draft step. Its read is let finish
    // and its answer dropped, as after a fault.
    if (withdraw_i && plan_q == PlanRead) begin
      drop_d = 1'b1;
    end
    if (squash_q && !abort_q && end_i) begin
      squash_d = 1'b0;
    end
    if (squash_done_i && squash_q) begin
      squash_d = 1'b0;
    end

    // A squash done in the cycle of a new abort still belongs to the previous squash
    if (squash_done_i && abort_q) begin
      abort_d = 1'b0;
      relaunch_held_d = 1'b0;
      if (!retry_allowed_i) begin
        parked_d = 1'b1;
        parked_event_d = 1'b1;
      end else if (relaunch_ok) begin
        plan_d = PlanLaunch;
        sent_d = 1'b0;
        drop_d = 1'b0;
        plan_step_d = run_step_q;
        plan_info_d = run_info_q;
      end
    end

    if (start_i) begin
      parked_d = 1'b0;
    end
  end

  // State registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q <= PlanIdle;
      sent_q <= 1'b0;
      drop_q <= 1'b0;
      busy_q <= 1'b0;
      abort_q <= 1'b0;
      squash_q <= 1'b0;
      squash_req_q <= 1'b0;
      relaunch_held_q <= 1'b0;
      parked_q <= 1'b0;
      parked_event_q <= 1'b0;
      read_errors_q <= '0;
      read_held_q <= 1'b0;
    end else begin
      plan_q <= plan_d;
      sent_q <= sent_d;
      drop_q <= drop_d;
      busy_q <= busy_d;
      abort_q <= abort_d;
      squash_q <= squash_d;
      squash_req_q <= squash_req_d;
      relaunch_held_q <= relaunch_held_d;
      parked_q <= parked_d;
      parked_event_q <= parked_event_d;
      read_errors_q <= read_errors_d;
      read_held_q <= read_held_d;
    end
  end

  // Step parameters and results are read only under the state above
  always_ff @(posedge clk_i) begin
    plan_info_q <= plan_info_d;
    plan_step_q <= plan_step_d;
    run_info_q  <= run_info_d;
    run_step_q  <= run_step_d;
    results_q   <= results_d;
  end

  // Outputs
  assign read_request_o = plan_q == PlanRead && !sent_q;
  assign parked_o = parked_event_q;
  assign squash_req_o = squash_req_q;
  assign status_o = '{
          plan: plan_q,
          busy: busy_q,
          aborted: abort_q || read_held_q,
          squashing: squash_q,
          parked: parked_q
      };
  assign drafting_o = (plan_q != PlanIdle && plan_info_q.kind == StepDraft)
      || (busy_q && run_info_q.kind == StepDraft);
  assign plan_step_o = plan_step_q;
  assign plan_info_o = plan_info_q;
  assign run_info_o = run_info_q;
  assign run_step_o = run_step_q;
  assign results_o = results_q;

  // State for the register port
  always_comb begin
    if (parked_q) begin
      state_o = CtxParked;
    end else if (abort_q || read_held_q) begin
      state_o = CtxFaulted;
    end else if (squash_q) begin
      state_o = CtxSquashing;
    end else if (busy_q || plan_q != PlanIdle) begin
      state_o = CtxRunning;
    end else begin
      state_o = CtxIdle;
    end
  end

  // Checks
  `FN_ASSERT(launch_only_planned_a, launch_accept_i |-> plan_q == PlanLaunch && !busy_q)
  `FN_ASSERT(read_issued_only_requested_a, read_issued_i |-> read_request_o)
  `FN_ASSERT(read_done_only_reading_a, read_done_i |-> plan_q == PlanRead)
  // A withdrawing commit holds the history port, which has one access out at a time
  `FN_ASSERT(withdraw_not_read_done_a, withdraw_i |-> !read_done_i)
  `FN_ASSERT(squash_only_idle_plan_a, squash_q |-> plan_q == PlanIdle && !busy_q)
  `FN_ASSERT(squash_not_reading_a, squash_i |-> plan_q != PlanRead)
  `FN_ASSERT(read_errors_bound_a, read_errors_q <= HistRetryW'(HistReadRetries))
  `FN_ASSERT(held_not_reading_a, read_held_q |-> plan_q == PlanIdle && !busy_q)
  `FN_ASSERT(aborted_no_read_a, abort_q || parked_q |-> !read_request_o)
  `FN_ASSERT_KNOWN(end_known_a, end_i)
  `FN_COVER(read_fault_c, read_fault_o)
  `FN_COVER(read_retry_ok_c,
            read_done_i && !read_error_i && read_errors_q == HistRetryW'(HistReadRetries))

endmodule
