// Abort, fault record and retry count of one context.
// The first event of a context starts an abort and its record. Later events merge into the abort
// until the scheduler reports squash done for it. An abort with any fault other than a host abort
// in it is relaunched while RETRY_BUDGET allows and then uses one retry, and a host abort alone is
// always relaunched.

`include "fn_assert.svh"

module fn_fault_ctx
  import fn_pkg::*;
  import fn_fault_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Events of this context, already filtered for epoch
    input logic   [NumSources-1:0] event_valid_i,
    input fault_t [NumSources-1:0] event_i,

    input logic              squash_done_i,
    input logic              run_start_i,
    input logic [RetryW-1:0] retry_budget_i,

    output logic   abort_req_o,
    output epoch_t abort_epoch_o,
    output logic   aborting_o,
    output logic   retry_allowed_o,

    // Fault record
    output logic   record_valid_o,
    input  logic   record_ready_i,
    output fault_t record_o
);

  localparam logic [NumSources-1:0] HostMask = NumSources'(1) << SourceHost;

  logic   any_event;
  logic   any_fault;
  logic   start;
  logic   done;
  logic   retry_allowed;
  fault_t first;

  logic busy_q, busy_d;
  logic abort_req_q;
  logic counted_q, counted_d;
  logic [RetryW-1:0] used_q, used_d;
  logic record_valid_q, record_valid_d;
  fault_t record_q, record_d;

  // Highest priority event
  always_comb begin
    first = '0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (event_valid_i[source]) first = event_i[source];
    end
  end

  assign any_event = |event_valid_i;
  assign any_fault = |(event_valid_i & ~HostMask);
  assign start = any_event && !busy_q;

  // A squash done in the cycle of our request belongs to an earlier squash, and the
  // scheduler takes the request as a new abort.
  assign done = busy_q && !abort_req_q && squash_done_i;

  assign retry_allowed = !(counted_q || any_fault) || used_q < retry_budget_i;

  // Abort state
  always_comb begin
    busy_d = busy_q;
    counted_d = counted_q;
    if (start) begin
      busy_d = 1'b1;
      counted_d = any_fault;
    end else if (done) begin
      busy_d = 1'b0;
      counted_d = 1'b0;
    end else if (busy_q) begin
      counted_d = counted_q || any_fault;
    end
  end

  // Retry count
  always_comb begin
    used_d = used_q;
    if (run_start_i) begin
      used_d = '0;
    end else if (done && (counted_q || any_fault) && retry_allowed) begin
      used_d = used_q + RetryW'(1);
    end
  end

  // Record
  always_comb begin
    record_valid_d = record_valid_q && !record_ready_i;
    record_d = record_q;
    if (start) begin
      record_valid_d = 1'b1;
      record_d = first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      abort_req_q <= 1'b0;
      counted_q <= 1'b0;
      used_q <= '0;
      record_valid_q <= 1'b0;
      record_q <= '0;
    end else begin
      busy_q <= busy_d;
      abort_req_q <= start;
      counted_q <= counted_d;
      used_q <= used_d;
      record_valid_q <= record_valid_d;
      record_q <= record_d;
    end
  end

  assign abort_req_o = abort_req_q;
  assign abort_epoch_o = record_q.epoch;
  assign aborting_o = busy_q;
  assign retry_allowed_o = retry_allowed;
  assign record_valid_o = record_valid_q;
  assign record_o = record_q;

  // Assertions
  `FN_ASSERT(a_record_not_overwritten, start |-> !record_valid_q || record_ready_i)
  `FN_ASSERT(a_request_while_busy, abort_req_q |-> busy_q)
  `FN_ASSERT(a_used_within_budget, $rose(used_q != '0) |-> $past(retry_budget_i) != '0)
  `FN_ASSERT_KNOWN(a_abort_req_known, abort_req_o)
  `FN_ASSERT_KNOWN(a_record_valid_known, record_valid_o)
  `FN_COVER(c_merge, busy_q && any_event)
  `FN_COVER(c_merge_at_done, done && any_event)
  `FN_COVER(c_done_with_request, abort_req_q && squash_done_i)
  `FN_COVER(c_exhausted, done && counted_q && !retry_allowed)
  `FN_COVER(c_host_beyond_budget, done && !counted_q && !any_fault && used_q >= retry_budget_i)

endmodule
