// Issue of the queue heads of both contexts to the engines. A head issues when every counter named
// by its wait mask is non-zero and its engine takes it, and a CMP head also waits for the previous
// CMP instruction of its context and, for a MATMUL, for the issue of its paired stream. Each CMP
// engine picks between the contexts round robin and keeps its choice while it is not ready.

`include "fn_assert.svh"

module fn_sched_issue
  import fn_pkg::*;
  import fn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   [NumCtx-1:0] clear_i,
    input epoch_t [NumCtx-1:0] epoch_i,

    input  logic   [NumCtx-1:0][NumQueues-1:0] head_valid_i,
    input  entry_t [NumCtx-1:0][NumQueues-1:0] head_i,
    output logic   [NumCtx-1:0][NumQueues-1:0] issue_o,

    input logic [NumCtx-1:0][NumQueues-1:0][NumQueues-1:0] nonzero_i,
    input logic [NumCtx-1:0][NumQueues-1:0]                outstanding_full_i,
    input logic [NumCtx-1:0]                               cmp_idle_i,

    output logic [NumCtx-1:0] ld_cmd_valid_o,
    input  logic [NumCtx-1:0] ld_cmd_ready_i,
    output cmd_t [NumCtx-1:0] ld_cmd_o,

    output logic [NumCtx-1:0] st_cmd_valid_o,
    input  logic [NumCtx-1:0] st_cmd_ready_i,
    output cmd_t [NumCtx-1:0] st_cmd_o,

    output logic [NumCtx-1:0] dwl_cmd_valid_o,
    input  logic [NumCtx-1:0] dwl_cmd_ready_i,
    output cmd_t [NumCtx-1:0] dwl_cmd_o,

    output logic [NumCmpEngines-1:0] cmp_cmd_valid_o,
    input  logic [NumCmpEngines-1:0] cmp_cmd_ready_i,
    output cmd_t [NumCmpEngines-1:0] cmp_cmd_o
);

  localparam int unsigned CreditW = 8;

  logic [NumCtx-1:0][NumQueues-1:0] ready;
  // One credit counter per ring_e value, the one of RingNone stays zero
  logic [NumCtx-1:0][NumRings:0][CreditW-1:0] credit_d, credit_q;
  logic [NumCtx-1:0] last_matmul_d, last_matmul_q;
  logic [NumCtx-1:0] cmp_request;

  function automatic cmd_t make_cmd(ctx_t ctx, epoch_t epoch, entry_t entry);
    cmd_t cmd;
    cmd.ctx = ctx;
    cmd.epoch = epoch;
    cmd.opcode = entry.opcode;
    cmd.operands = entry.operands;
    cmd.ext_addr = entry.ext_addr;
    cmd.size_a = entry.size_a;
    cmd.size_b = entry.size_b;
    return cmd;
  endfunction

  // Heads whose parents allow them
  for (genvar c = 0; c < NumCtx; c++) begin : g_ready
    for (genvar q = 0; q < NumQueues; q++) begin : g_queue
      logic parents_ok;
      always_comb begin
        parents_ok = 1'b1;
        for (int p = 0; p < NumQueues; p++) begin
          if (head_i[c][q].wait_mask[p] && !nonzero_i[c][p][q]) begin
            parents_ok = 1'b0;
          end
        end
      end
      assign ready[c][q] = head_valid_i[c][q] && parents_ok && !outstanding_full_i[c][q];
    end

    // CMP order and stream pairing
    entry_t cmp_head;
    logic order_ok, pair_ok;
    assign cmp_head = head_i[c][QueueCmp];
    assign order_ok = cmp_idle_i[c] || (cmp_head.opcode == OpMatmul && last_matmul_q[c]);
    assign pair_ok = cmp_head.matmul_ring == RingNone || credit_q[c][cmp_head.matmul_ring] != '0;
    assign cmp_request[c] = ready[c][QueueCmp] && order_ok && pair_ok;
  end

  // LD, DWL and ST ports, one per context
  for (genvar c = 0; c < NumCtx; c++) begin : g_direct
    assign ld_cmd_valid_o[c] = ready[c][QueueLd];
    assign dwl_cmd_valid_o[c] = ready[c][QueueDwl];
    assign st_cmd_valid_o[c] = ready[c][QueueSt];
    assign ld_cmd_o[c] = make_cmd(ctx_t'(c), epoch_i[c], head_i[c][QueueLd]);
    assign dwl_cmd_o[c] = make_cmd(ctx_t'(c), epoch_i[c], head_i[c][QueueDwl]);
    assign st_cmd_o[c] = make_cmd(ctx_t'(c), epoch_i[c], head_i[c][QueueSt]);
    assign issue_o[c][QueueLd] = ld_cmd_valid_o[c] && ld_cmd_ready_i[c];
    assign issue_o[c][QueueDwl] = dwl_cmd_valid_o[c] && dwl_cmd_ready_i[c];
    assign issue_o[c][QueueSt] = st_cmd_valid_o[c] && st_cmd_ready_i[c];
  end

  // CMP engines, round robin between the contexts
  logic [NumCmpEngines-1:0] lock_d, lock_q;
  logic [NumCmpEngines-1:0] lock_ctx_d, lock_ctx_q;
  logic [NumCmpEngines-1:0] priority_d, priority_q;
  logic [NumCmpEngines-1:0] grant;
  logic [NumCmpEngines-1:0] cmp_fire;
  logic [NumCmpEngines-1:0][NumCtx-1:0] engine_request;

  for (genvar e = 0; e < NumCmpEngines; e++) begin : g_engine
    for (genvar c = 0; c < NumCtx; c++) begin : g_request
      assign engine_request[e][c] = cmp_request[c] &&
          head_i[c][QueueCmp].engine == cmp_engine_e'(e);
    end

    always_comb begin
      if (lock_q[e]) begin
        grant[e] = lock_ctx_q[e];
      end else if (engine_request[e] == '1) begin
        grant[e] = priority_q[e];
      end else begin
        grant[e] = engine_request[e][1];
      end
    end

    assign cmp_cmd_valid_o[e] = engine_request[e][grant[e]];
    assign cmp_cmd_o[e] = make_cmd(grant[e], epoch_i[grant[e]], head_i[grant[e]][QueueCmp]);
    assign cmp_fire[e] = cmp_cmd_valid_o[e] && cmp_cmd_ready_i[e];
    assign lock_d[e] = cmp_cmd_valid_o[e] && !cmp_cmd_ready_i[e];
    assign lock_ctx_d[e] = grant[e];
    assign priority_d[e] = cmp_fire[e] ? !grant[e] : priority_q[e];
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_cmp_issue
    always_comb begin
      issue_o[c][QueueCmp] = 1'b0;
      for (int e = 0; e < NumCmpEngines; e++) begin
        if (cmp_fire[e] && grant[e] == c[0]) begin
          issue_o[c][QueueCmp] = 1'b1;
        end
      end
    end
  end

  // Stream credits and the last CMP opcode
  always_comb begin
    credit_d = credit_q;
    last_matmul_d = last_matmul_q;
    for (int c = 0; c < NumCtx; c++) begin
      ring_e load_stream, draft_stream, matmul;
      load_stream = issue_o[c][QueueLd] ? head_i[c][QueueLd].stream_ring : RingNone;
      draft_stream = issue_o[c][QueueDwl] ? head_i[c][QueueDwl].stream_ring : RingNone;
      matmul = issue_o[c][QueueCmp] ? head_i[c][QueueCmp].matmul_ring : RingNone;
      if (issue_o[c][QueueCmp]) begin
        last_matmul_d[c] = head_i[c][QueueCmp].opcode == OpMatmul;
      end

      // LD streams fill the WB and KVB, DWL streams the draft ring, so at most one per ring
      for (int r = 0; r < NumRings; r++) begin
        logic add, take;
        add  = load_stream == ring_e'(r) || draft_stream == ring_e'(r);
        take = matmul == ring_e'(r);
        if (add && !take) begin
          credit_d[c][r] = credit_q[c][r] + 1'b1;
        end else if (take && !add) begin
          credit_d[c][r] = credit_q[c][r] - 1'b1;
        end
      end
      if (clear_i[c]) begin
        credit_d[c] = '0;
        last_matmul_d[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      last_matmul_q <= '0;
      lock_q <= '0;
      lock_ctx_q <= '0;
      priority_q <= '0;
    end else begin
      credit_q <= credit_d;
      last_matmul_q <= last_matmul_d;
      lock_q <= lock_d;
      lock_ctx_q <= lock_ctx_d;
      priority_q <= priority_d;
    end
  end

  // Checks
  for (genvar c = 0; c < NumCtx; c++) begin : g_check
    for (genvar r = 0; r < NumRings; r++) begin : g_ring
      `FN_ASSERT(credit_no_wrap_a, credit_q[c][r] == '1 |-> credit_d[c][r] != '0 || clear_i[c])
    end
    `FN_ASSERT(ld_held_a,
               ld_cmd_valid_o[c] && !ld_cmd_ready_i[c] && !clear_i[c] |=>
               ld_cmd_valid_o[c] && $stable(
                   ld_cmd_o[c]
               ))
    `FN_ASSERT(stream_queue_only_a,
               head_valid_i[c][QueueSt] |-> head_i[c][QueueSt].stream_ring == RingNone)
  end
  for (genvar e = 0; e < NumCmpEngines; e++) begin : g_engine_check
    `FN_ASSERT(cmp_held_a,
               cmp_cmd_valid_o[e] && !cmp_cmd_ready_i[e] && !clear_i[grant[e]] |=>
               cmp_cmd_valid_o[e] && $stable(
                   cmp_cmd_o[e]
               ))
  end

endmodule
