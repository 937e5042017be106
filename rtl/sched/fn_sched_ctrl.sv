// Step control of both contexts: launch, END retirement, faults, epochs and aborts. A launch runs a
// short prologue in which the register port makes the armed set active, then fetch begins at index
// zero. A squash or abort empties the context, bumps its epoch and waits until no write and no
// engine is busy for it, then clears the counters and reports squash done.

`include "fn_assert.svh"

module fn_sched_ctrl
  import fn_pkg::*;
  import fn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 launch_valid_i,
    output logic                 launch_ready_o,
    input  launch_t              launch_i,
    output logic    [NumCtx-1:0] launch_taken_o,
    output step_t   [NumCtx-1:0] step_o,
    output logic    [NumCtx-1:0] step_start_o,
    output logic    [NumCtx-1:0] fetch_start_o,
    output logic    [NumCtx-1:0] base_load_o,
    output logic    [NumCtx-1:0] kill_o,
    output logic    [NumCtx-1:0] counter_clear_o,

    input  logic   [NumCtx-1:0] squash_req_i,
    input  epoch_t [NumCtx-1:0] squash_epoch_i,
    input  logic   [NumCtx-1:0] abort_req_i,
    input  epoch_t [NumCtx-1:0] abort_epoch_i,
    output logic   [NumCtx-1:0] squash_done_o,
    output logic   [NumCtx-1:0] squash_fault_o,
    output logic   [NumCtx-1:0] abort_o,
    output epoch_t [NumCtx-1:0] epoch_o,
    input  logic   [NumCtx-1:0] dma_wr_busy_i,
    input  logic   [NumCtx-1:0] engine_busy_i,

    input logic         [NumCtx-1:0] end_reached_i,
    input prog_addr_t   [NumCtx-1:0] end_index_i,
    input logic         [NumCtx-1:0] decode_empty_i,
    input logic         [NumCtx-1:0] queues_empty_i,
    input logic         [NumCtx-1:0] outstanding_empty_i,
    input logic         [NumCtx-1:0] counters_zero_i,
    input logic         [NumCtx-1:0] decode_fault_i,
    input fault_cause_e [NumCtx-1:0] decode_cause_i,
    input prog_addr_t   [NumCtx-1:0] decode_index_i,
    input logic         [NumCtx-1:0] overflow_i,
    input prog_addr_t   [NumCtx-1:0] overflow_index_i,
    input logic         [NumCtx-1:0] issued_i,
    input logic         [NumCtx-1:0] accepted_i,

    output logic                fault_valid_o,
    output fault_t              fault_o,
    output logic                end_valid_o,
    output ctx_t                end_ctx_o,
    output logic   [NumCtx-1:0] first_issue_o,
    output logic   [NumCtx-1:0] ctx_has_work_o,
    output logic   [NumCtx-1:0] ctx_progress_o
);

  localparam int unsigned PrologueW = $clog2(PrologueCycles + 1);
  localparam int unsigned DrainW = $clog2(DrainMinCycles + 1);

  phase_e [NumCtx-1:0] phase_d, phase_q;
  step_t [NumCtx-1:0] step_d, step_q;
  epoch_t [NumCtx-1:0] epoch_d, epoch_q;
  logic [NumCtx-1:0][PrologueW-1:0] prologue_d, prologue_q;
  logic [NumCtx-1:0][DrainW-1:0] drain_d, drain_q;
  logic [NumCtx-1:0] step_start_d, step_start_q;
  logic [NumCtx-1:0] abort_d, abort_q;
  logic [NumCtx-1:0] squash_done_d, squash_done_q;
  logic [NumCtx-1:0] first_armed_d, first_armed_q;
  logic [NumCtx-1:0] first_issue_d, first_issue_q;
  logic [NumCtx-1:0] fault_pending_d, fault_pending_q;
  fault_t [NumCtx-1:0] fault_record_d, fault_record_q;
  logic [NumCtx-1:0] end_pending_d, end_pending_q;
  logic fault_valid_d, fault_valid_q;
  fault_t fault_d, fault_q;
  logic end_valid_d, end_valid_q;
  ctx_t end_ctx_d, end_ctx_q;
  logic [NumCtx-1:0] has_work_q, progress_q;
  logic [NumCtx-1:0] pending_squash_d, pending_squash_q;
  logic [NumCtx-1:0] pending_abort_d, pending_abort_q;
  logic [NumCtx-1:0] with_fault_d, with_fault_q;
  logic [NumCtx-1:0] squash_fault_d, squash_fault_q;

  // Faults found by decode and the counters, a cycle late
  logic [NumCtx-1:0] found_fault_q;
  logic [NumCtx-1:0] found_overflow_q;
  fault_cause_e [NumCtx-1:0] found_cause_q;
  prog_addr_t [NumCtx-1:0] found_index_q, found_overflow_index_q;
  logic [NumCtx-1:0] fault_seen;
  fault_t [NumCtx-1:0] fault_found;

  logic launch_fire;
  logic [NumCtx-1:0] abort_start, end_ready, step_running;
  logic [NumCtx-1:0] squash_take, abort_take, request;

  assign launch_ready_o = phase_q[launch_i.ctx] == PhaseIdle && !request[launch_i.ctx];
  assign launch_fire = launch_valid_i && launch_ready_o;

  for (genvar c = 0; c < NumCtx; c++) begin : g_strobes
    assign launch_taken_o[c] = launch_fire && launch_i.ctx == ctx_t'(c);

    // Requests of an old epoch are dropped, and a squash needs a running step
    assign step_running[c] = phase_q[c] == PhasePrologue || phase_q[c] == PhaseRun ||
        phase_q[c] == PhaseFaulted;
    assign squash_take[c] = squash_req_i[c] && squash_epoch_i[c] == epoch_q[c] && step_running[c];
    assign abort_take[c] = abort_req_i[c] && abort_epoch_i[c] == epoch_q[c];
    assign request[c] = phase_q[c] != PhaseDrain &&
        ((pending_squash_q[c] && step_running[c]) || squash_take[c] || pending_abort_q[c] ||
         abort_take[c]);

    // Nothing in flight is judged by its epoch alone, so the bump never waits: an abort marks
    // every tracker, row and queued word of the context stale, and squash done waits for them
    assign abort_start[c] = request[c];
    assign end_ready[c] = phase_q[c] == PhaseRun && end_reached_i[c] && decode_empty_i[c] &&
        queues_empty_i[c] && outstanding_empty_i[c] && !dma_wr_busy_i[c];
  end

  assign kill_o = abort_start;

  // An overflow depends on the issue of the same cycle, which runs from the queue heads through
  // the engine arbitration, so the faults are registered before they reach the record. A fault
  // seen this way was found before any abort of this cycle and is kept by it. Both indices are
  // registered as they are and the overflow picks one after the register, which keeps the late
  // overflow off the select of every index bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_fault_q <= '0;
      found_overflow_q <= '0;
    end else begin
      found_fault_q <= overflow_i | decode_fault_i;
      found_overflow_q <= overflow_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      found_cause_q[c] <= decode_cause_i[c];
      found_index_q[c] <= decode_index_i[c];
      found_overflow_index_q[c] <= overflow_index_i[c];
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_found
    assign fault_seen[c] = found_fault_q[c] && phase_q[c] == PhaseRun;
    assign fault_found[c] = '{
            ctx: ctx_t'(c),
            epoch: epoch_q[c],
            cause: found_overflow_q[c] ? FaultCounterOverflow : found_cause_q[c],
            addr: ExtAddrW'(found_overflow_q[c] ? found_overflow_index_q[c] : found_index_q[c])
        };
  end

  // Context phases
  always_comb begin
    phase_d = phase_q;
    step_d = step_q;
    epoch_d = epoch_q;
    prologue_d = prologue_q;
    drain_d = drain_q;
    step_start_d = '0;
    abort_d = '0;
    squash_done_d = '0;
    fetch_start_o = '0;
    base_load_o = '0;
    counter_clear_o = '0;
    first_armed_d = first_armed_q;
    first_issue_d = '0;
    pending_squash_d = pending_squash_q | squash_take;
    pending_abort_d = pending_abort_q | (abort_take & ~abort_start);
    with_fault_d = with_fault_q;
    squash_fault_d = '0;
    fault_pending_d = fault_pending_q;
    fault_record_d = fault_record_q;
    end_pending_d = end_pending_q;

    for (int c = 0; c < NumCtx; c++) begin
      case (phase_q[c])
        PhaseIdle: begin
          pending_squash_d[c] = 1'b0;
          if (launch_taken_o[c]) begin
            phase_d[c] = PhasePrologue;
            step_d[c] = launch_i.step;
            prologue_d[c] = PrologueW'(PrologueCycles);
            step_start_d[c] = 1'b1;
            first_armed_d[c] = 1'b1;
          end
        end
        PhasePrologue: begin
          prologue_d[c] = prologue_q[c] - 1'b1;
          if (prologue_q[c] == PrologueW'(1)) begin
            base_load_o[c] = 1'b1;
            fetch_start_o[c] = 1'b1;
            phase_d[c] = PhaseRun;
          end
        end
        PhaseRun: begin
          if (fault_seen[c]) begin
            phase_d[c] = PhaseFaulted;
            fault_pending_d[c] = 1'b1;
            fault_record_d[c] = fault_found[c];
          end else if (end_ready[c]) begin
            if (counters_zero_i[c]) begin
              phase_d[c] = PhaseIdle;
              end_pending_d[c] = 1'b1;
            end else begin
              phase_d[c] = PhaseFaulted;
              fault_pending_d[c] = 1'b1;
              fault_record_d[c].ctx = ctx_t'(c);
              fault_record_d[c].epoch = epoch_q[c];
              fault_record_d[c].cause = FaultCounterAtEnd;
              fault_record_d[c].addr = ExtAddrW'(end_index_i[c]);
            end
          end
        end
        PhaseDrain: begin
          if (drain_q[c] != '0) begin
            drain_d[c] = drain_q[c] - 1'b1;
          end else if (!dma_wr_busy_i[c] && !engine_busy_i[c]) begin
            phase_d[c] = PhaseIdle;
            counter_clear_o[c] = 1'b1;
            squash_done_d[c] = 1'b1;
            squash_fault_d[c] = with_fault_q[c];
          end
          if (abort_take[c]) begin
            with_fault_d[c] = 1'b1;
          end
          pending_squash_d[c] = 1'b0;
          pending_abort_d[c]  = 1'b0;
        end
        default: ;
      endcase

      if (first_armed_q[c] && issued_i[c]) begin
        first_armed_d[c] = 1'b0;
        first_issue_d[c] = 1'b1;
      end

      // Abort: a fault or END found in the same cycle belongs to dropped work
      if (abort_start[c]) begin
        phase_d[c] = PhaseDrain;
        epoch_d[c] = epoch_q[c] + 1'b1;
        drain_d[c] = DrainW'(DrainMinCycles);
        abort_d[c] = 1'b1;
        first_armed_d[c] = 1'b0;
        with_fault_d[c] = pending_abort_q[c] || abort_take[c];
        pending_squash_d[c] = 1'b0;
        pending_abort_d[c] = 1'b0;
        fault_pending_d[c] = fault_pending_q[c] || fault_seen[c];
        fault_record_d[c] = fault_seen[c] ? fault_found[c] : fault_record_q[c];
        end_pending_d[c] = end_pending_q[c];
      end
    end

    // Fault and END reports, one of each per cycle
    fault_valid_d = 1'b0;
    fault_d = fault_q;
    end_valid_d = 1'b0;
    end_ctx_d = end_ctx_q;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (fault_pending_q[c]) begin
        fault_valid_d = 1'b1;
        fault_d = fault_record_q[c];
      end
      if (end_pending_q[c]) begin
        end_valid_d = 1'b1;
        end_ctx_d   = ctx_t'(c);
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (fault_valid_d && fault_d.ctx == ctx_t'(c)) begin
        fault_pending_d[c] = 1'b0;
      end
      if (end_valid_d && end_ctx_d == ctx_t'(c)) begin
        end_pending_d[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= {NumCtx{PhaseIdle}};
      step_q <= '0;
      epoch_q <= '0;
      prologue_q <= '0;
      drain_q <= '0;
      step_start_q <= '0;
      abort_q <= '0;
      squash_done_q <= '0;
      first_armed_q <= '0;
      first_issue_q <= '0;
      fault_pending_q <= '0;
      fault_record_q <= '0;
      end_pending_q <= '0;
      fault_valid_q <= 1'b0;
      fault_q <= '0;
      end_valid_q <= 1'b0;
      end_ctx_q <= '0;
      has_work_q <= '0;
      progress_q <= '0;
      pending_squash_q <= '0;
      pending_abort_q <= '0;
      with_fault_q <= '0;
      squash_fault_q <= '0;
    end else begin
      phase_q <= phase_d;
      step_q <= step_d;
      epoch_q <= epoch_d;
      prologue_q <= prologue_d;
      drain_q <= drain_d;
      step_start_q <= step_start_d;
      abort_q <= abort_d;
      squash_done_q <= squash_done_d;
      first_armed_q <= first_armed_d;
      first_issue_q <= first_issue_d;
      fault_pending_q <= fault_pending_d;
      fault_record_q <= fault_record_d;
      end_pending_q <= end_pending_d;
      fault_valid_q <= fault_valid_d;
      fault_q <= fault_d;
      end_valid_q <= end_valid_d;
      end_ctx_q <= end_ctx_d;
      pending_squash_q <= pending_squash_d;
      pending_abort_q <= pending_abort_d;
      with_fault_q <= with_fault_d;
      squash_fault_q <= squash_fault_d;
      for (int c = 0; c < NumCtx; c++) begin
        has_work_q[c] <= phase_q[c] != PhaseIdle && phase_q[c] != PhaseDrain &&
            (!queues_empty_i[c] || !outstanding_empty_i[c]);
        progress_q[c] <= issued_i[c] || accepted_i[c];
      end
    end
  end

  assign step_o = step_q;
  assign step_start_o = step_start_q;
  assign abort_o = abort_q;
  assign squash_done_o = squash_done_q;
  assign squash_fault_o = squash_fault_q;
  assign epoch_o = epoch_q;
  assign first_issue_o = first_issue_q;
  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;
  assign end_valid_o = end_valid_q;
  assign end_ctx_o = end_ctx_q;
  assign ctx_has_work_o = has_work_q;
  assign ctx_progress_o = progress_q;

  // Checks
  for (genvar c = 0; c < NumCtx; c++) begin : g_check
    `FN_ASSERT(launch_only_when_idle_a, launch_taken_o[c] |-> phase_q[c] == PhaseIdle)
    `FN_ASSERT(no_issue_while_draining_a, phase_q[c] == PhaseDrain |-> !issued_i[c])
    `FN_ASSERT(done_after_abort_a, squash_done_q[c] |-> phase_q[c] == PhaseIdle)
    `FN_ASSERT(epoch_steps_by_one_a,
               epoch_q[c] != $past(epoch_q[c]) |-> epoch_q[c] == epoch_t'($past(epoch_q[c]) + 1'b1))
  end

  // The speculation controller withdraws a waiting launch when its context is aborted, and keeps
  // it in every other case
  `FN_ASSERT(launch_hold_a,
             launch_valid_i && !launch_ready_o && !abort_req_i[launch_i.ctx] |=> launch_valid_i)
  `FN_ASSERT(launch_stable_a,
             launch_valid_i && !launch_ready_o && !abort_req_i[launch_i.ctx] |=> $stable(launch_i))

endmodule
