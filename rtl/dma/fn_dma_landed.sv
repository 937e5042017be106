// In-order landing of one context's read units.
// Every burst (or K row) is a unit, entered in issue order and marked when its last word is in the
// scratchpad. Units leave in order, advancing the ring watermarks and posting the completion of
// the command whose last unit they are, so a watermark never passes a word that has not landed.

`include "fn_assert.svh"

module fn_dma_landed
  import fn_pkg::*;
  import fn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                alloc_i,
    input  logic   [BeatsW-1:0] alloc_words_i,
    input  dest_e               alloc_dest_i,
    input  logic                alloc_last_i,
    input  epoch_t              alloc_epoch_i,
    input  logic                alloc_done_i,
    output logic   [ UnitW-1:0] alloc_unit_o,
    output logic                full_o,

    input logic [1:0]            done_valid_i,
    input logic [1:0][UnitW-1:0] done_unit_i,
    input logic [1:0]            done_error_i,

    input logic abort_i,
    input logic ring_reset_i,

    output ring_ptr_t wb_landed_o,
    output ring_ptr_t kvb_landed_o,
    output logic      cpl_valid_o,
    output epoch_t    cpl_epoch_o,
    output logic      busy_o
);

  logic [UnitsPerCtx-1:0] done_d, done_q;
  logic [UnitsPerCtx-1:0] stale_d, stale_q;
  logic [UnitsPerCtx-1:0] error_d, error_q;
  logic failed_d, failed_q;
  logic [UnitsPerCtx-1:0][BeatsW-1:0] words_q;
  dest_e [UnitsPerCtx-1:0] dest_q;
  logic [UnitsPerCtx-1:0] last_q;
  epoch_t [UnitsPerCtx-1:0] epoch_q;
  logic [UnitW-1:0] head_d, head_q, tail_d, tail_q;
  logic [UnitW:0] count_d, count_q;
  ring_ptr_t wb_landed_d, wb_landed_q, kvb_landed_d, kvb_landed_q;
  logic cpl_valid_d, cpl_valid_q;
  epoch_t cpl_epoch_d, cpl_epoch_q;
  logic retire;

  assign alloc_unit_o = tail_q;
  assign full_o = count_q == (UnitW + 1)'(UnitsPerCtx);
  assign retire = count_q != '0 && done_q[head_q];

  always_comb begin
    done_d = done_q;
    stale_d = stale_q;
    error_d = error_q;
    failed_d = failed_q;
    head_d = head_q;
    tail_d = tail_q;
    count_d = count_q;
    wb_landed_d = wb_landed_q;
    kvb_landed_d = kvb_landed_q;
    cpl_valid_d = 1'b0;
    cpl_epoch_d = epoch_q[head_q];

    for (int port = 0; port < 2; port++) begin
      if (done_valid_i[port]) begin
        done_d[done_unit_i[port]]  = 1'b1;
        error_d[done_unit_i[port]] = done_error_i[port];
      end
    end

    // Oldest unit leaves
    if (retire) begin
      head_d = head_q + 1'b1;
      if (!stale_q[head_q]) begin
        if (dest_q[head_q] == DestWb) wb_landed_d = wb_landed_q + ring_ptr_t'(words_q[head_q]);
        if (dest_q[head_q] == DestKvb) kvb_landed_d = kvb_landed_q + ring_ptr_t'(words_q[head_q]);
        // A command with a failed burst never completes
        cpl_valid_d = last_q[head_q] && !failed_q && !error_q[head_q];
        failed_d = (failed_q || error_q[head_q]) && !last_q[head_q];
      end
    end

    // Units already issued belong to the old epoch
    if (abort_i) begin
      stale_d  = '1;
      failed_d = 1'b0;
    end

    if (alloc_i) begin
      tail_d = tail_q + 1'b1;
      done_d[tail_q] = alloc_done_i;
      error_d[tail_q] = 1'b0;
      stale_d[tail_q] = 1'b0;
    end
    count_d = count_q + (UnitW + 1)'(alloc_i) - (UnitW + 1)'(retire);

    if (ring_reset_i) begin
      wb_landed_d  = '0;
      kvb_landed_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      stale_q <= '0;
      error_q <= '0;
      failed_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      wb_landed_q <= '0;
      kvb_landed_q <= '0;
      cpl_valid_q <= 1'b0;
    end else begin
      done_q <= done_d;
      stale_q <= stale_d;
      error_q <= error_d;
      failed_q <= failed_d;
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      wb_landed_q <= wb_landed_d;
      kvb_landed_q <= kvb_landed_d;
      cpl_valid_q <= cpl_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cpl_epoch_q <= cpl_epoch_d;
    if (alloc_i) begin
      words_q[tail_q] <= alloc_words_i;
      dest_q[tail_q]  <= alloc_dest_i;
      last_q[tail_q]  <= alloc_last_i;
      epoch_q[tail_q] <= alloc_epoch_i;
    end
  end

  assign wb_landed_o = wb_landed_q;
  assign kvb_landed_o = kvb_landed_q;
  assign cpl_valid_o = cpl_valid_q;
  assign cpl_epoch_o = cpl_epoch_q;
  // Old-epoch units still wait for their bursts, but no longer keep the context busy
  assign busy_o = count_q != '0 && !stale_q[tail_q-1'b1];

  // Checks
  `FN_ASSERT(alloc_not_full_a, alloc_i |-> !full_o)
  `FN_ASSERT(done_in_window_a,
             done_valid_i[0] |-> UnitW'(done_unit_i[0] - head_q) < count_q[UnitW-1:0] || full_o)
  `FN_ASSERT(done_once_a, done_valid_i[0] |-> !done_q[done_unit_i[0]])
  `FN_ASSERT(done_once1_a, done_valid_i[1] |-> !done_q[done_unit_i[1]])
  `FN_ASSERT(two_done_differ_a, &done_valid_i |-> done_unit_i[0] != done_unit_i[1])

endmodule
