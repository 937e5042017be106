// History window of a draft program switch. From the start of a program load of the draft until
// the switch it makes is taken, we read the committed entries from the window floor F onwards
// into sixteen slots, one per entry modulo 16, ahead of the switch's catch-up step. That step
// then launches from the slots, so a restart after a squash need not wait for the token history.
// The slots hold entries lo to hi - 1, each read extends hi by up to eight entries towards
// min(F + 16, end of the history), and a commit that lands at hi adds its own tokens. The reads
// are the draft's, so a read that fails more than HistReadRetries times in a row faults the draft,
// and the window then waits for the squash done that ends the abort. A parked draft reads
// nothing, so the window gives up a read not yet issued and makes no new one until START.

`include "fn_assert.svh"

module fn_spec_window
  import fn_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic active_i,
    input logic parked_i,
    input logic abort_i,
    input logic squash_done_i,
    input logic load_start_i,
    input logic load_done_i,
    input logic switch_pending_i,
    input pos_t floor_i,
    input logic floor_valid_i,
    input pos_t history_end_i,
    input pos_t switch_end_i,

    // Commits
    input logic                    commit_i,
    input pos_t                    commit_entry_i,
    input logic   [           3:0] commit_count_i,
    input token_t [TokenLanes-1:0] commit_tokens_i,

    // History reads
    output logic                    read_request_o,
    output pos_t                    read_index_o,
    output logic   [           3:0] read_count_o,
    input  logic                    read_issued_i,
    input  logic                    read_done_i,
    input  logic                    read_error_i,
    input  token_t [TokenLanes-1:0] read_tokens_i,
    output logic                    read_fault_o,

    output logic                    busy_o,
    output logic                    covered_o,
    output token_t [DraftSlots-1:0] tokens_o
);

  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam int unsigned RoomW = $clog2(DraftSlots + 1);

  pos_t low_d, low_q;
  pos_t high_d, high_q;
  token_t [DraftSlots-1:0] slots_d, slots_q;
  logic request_d, request_q;
  logic busy_d, busy_q;
  logic cancel_d, cancel_q;
  logic [HistRetryW-1:0] read_errors_d, read_errors_q;
  logic held_d, held_q;
  pos_t read_index_d, read_index_q;
  logic [3:0] read_count_d, read_count_q;
  pos_t read_end_d, read_end_q;
  logic [SettleW-1:0] settle_d, settle_q;
  logic loading_q;

  // A load reads for at least one LPDDR latency, so following it from its start lets the window
  // fill before the switch is pending, whenever the load completes
  logic follow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= 1'b0;
    end else if (load_start_i) begin
      loading_q <= 1'b1;
    end else if (load_done_i) begin
      loading_q <= 1'b0;
    end
  end

  assign follow = active_i && !parked_i && (switch_pending_i || loading_q);

  // Next read, three stages from the floor and the end of the history. A decision formed from a
  // floor or end that has moved since still reads committed entries only, because the end never
  // falls during a run, so it is taken as it is and corrected by the next one. The window itself
  // must not move under a decision, which the settle count makes sure of.
  logic wanted_a, outside_a;
  pos_t floor_a, end_a, window_end_a;
  logic wanted_b, reset_b;
  pos_t from_b, end_b;
  logic wanted_c, reset_c, ahead_c;
  pos_t from_c, floor_c;
  logic [3:0] count_c;
  logic [32:0] gap_b;
  pos_t floor_b;

  assign gap_b = {1'b0, end_b} - {1'b0, from_b};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wanted_a <= 1'b0;
      wanted_b <= 1'b0;
      wanted_c <= 1'b0;
    end else begin
      wanted_a <= follow && floor_valid_i;
      wanted_b <= wanted_a;
      wanted_c <= wanted_b;
    end
  end

  always_ff @(posedge clk_i) begin
    outside_a <= floor_i < low_q || floor_i > high_q;
    floor_a <= floor_i;
    end_a <= history_end_i;
    window_end_a <= floor_i + pos_t'(DraftSlots);

    reset_b <= outside_a;
    from_b <= outside_a ? floor_a : high_q;
    end_b <= window_end_a < end_a ? window_end_a : end_a;
    floor_b <= floor_a;

    reset_c <= reset_b;
    ahead_c <= !gap_b[32] && gap_b[31:0] != '0;
    count_c <= gap_b > 33'(TokenLanes) ? 4'(TokenLanes) : gap_b[3:0];
    from_c <= from_b;
    floor_c <= floor_b;
  end

  // Reads, commits and the window
  logic issue, append;
  logic [RoomW-1:0] room;
  logic [3:0] append_count;

  assign issue = wanted_c && ahead_c && follow && !busy_q && settle_q == '0 && !held_q;
  assign append = commit_i && !issue && !busy_q && settle_q == '0 && commit_entry_i == high_q;
  // The count starts again at an abort or squash done, also for an error in the same cycle. A
  // squash done may park the draft, which then faults no more.
  assign read_fault_o = read_done_i && read_error_i && !cancel_q
      && read_errors_q == HistRetryW'(HistReadRetries) && !abort_i && !squash_done_i;
  assign room = RoomW'(DraftSlots) - (RoomW'(high_q) - RoomW'(low_q));
  assign append_count = RoomW'(commit_count_i) < room ? commit_count_i : 4'(room);

  always_comb begin
    low_d = low_q;
    high_d = high_q;
    slots_d = slots_q;
    request_d = request_q;
    busy_d = busy_q;
    cancel_d = cancel_q;
    read_index_d = read_index_q;
    read_count_d = read_count_q;
    read_end_d = read_end_q;
    settle_d = settle_q == '0 ? '0 : settle_q - 1'b1;
    read_errors_d = read_errors_q;
    held_d = held_q;

    // The entries below the decision's floor are given up at once, because the read overwrites
    // the slots of the entries sixteen below its own
    if (issue) begin
      request_d = 1'b1;
      busy_d = 1'b1;
      cancel_d = 1'b0;
      read_index_d = from_c;
      read_count_d = count_c;
      read_end_d = from_c + pos_t'(count_c);
      low_d = floor_c;
      if (reset_c) begin
        high_d = from_c;
      end
      settle_d = SettleW'(SettleCycles);
    end

    if (read_issued_i) begin
      request_d = 1'b0;
    end

    if (parked_i && request_q) begin
      request_d = 1'b0;
      busy_d = 1'b0;
      settle_d = SettleW'(SettleCycles);
    end

    // A failed read is left out, and the next decision asks for the same entries again
    if (read_done_i) begin
      busy_d = 1'b0;
      if (!read_error_i && !cancel_q) begin
        for (int lane = 0; lane < TokenLanes; lane++) begin
          if (4'(lane) < read_count_q) begin
            slots_d[read_index_q[DraftSlotW-1:0]+DraftSlotW'(lane)] = read_tokens_i[lane];
          end
        end
        high_d = read_end_q;
      end
      settle_d = SettleW'(SettleCycles);
    end

    // Failed reads in a row
    if (read_done_i && !cancel_q) begin
      read_errors_d = read_error_i ? read_errors_q + HistRetryW'(1) : '0;
    end
    if (read_fault_o) begin
      read_errors_d = '0;
      held_d = 1'b1;
    end
    if (abort_i || squash_done_i || start_i) begin
      read_errors_d = '0;
    end
    if (squash_done_i || start_i) begin
      held_d = 1'b0;
    end

    // Early in a run the window reaches the end of the history, and the commit's tokens are the
    // next entries. Taking them here saves a read of what the controller has just written.
    if (append) begin
      for (int lane = 0; lane < TokenLanes; lane++) begin
        if (4'(lane) < append_count) begin
          slots_d[commit_entry_i[DraftSlotW-1:0]+DraftSlotW'(lane)] = commit_tokens_i[lane];
        end
      end
      high_d   = high_q + pos_t'(append_count);
      settle_d = SettleW'(SettleCycles);
    end

    // A new run starts empty, and a read still out belongs to the last one
    if (start_i) begin
      low_d = '0;
      high_d = '0;
      cancel_d = busy_d;
      settle_d = SettleW'(SettleCycles);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
      high_q <= '0;
      request_q <= 1'b0;
      busy_q <= 1'b0;
      cancel_q <= 1'b0;
      settle_q <= '0;
      read_errors_q <= '0;
      held_q <= 1'b0;
    end else begin
      low_q <= low_d;
      high_q <= high_d;
      request_q <= request_d;
      busy_q <= busy_d;
      cancel_q <= cancel_d;
      settle_q <= settle_d;
      read_errors_q <= read_errors_d;
      held_q <= held_d;
    end
  end

  // Slots and read parameters are used only between low and high, or while busy
  always_ff @(posedge clk_i) begin
    slots_q <= slots_d;
    read_index_q <= read_index_d;
    read_count_q <= read_count_d;
    read_end_q <= read_end_d;
  end

  // Coverage of the switch's catch-up, registered. It holds only while the floor stages and the
  // window are the same as in the cycle it was formed.
  logic covered_q, floor_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      covered_q <= 1'b0;
      floor_valid_q <= 1'b0;
    end else begin
      covered_q <= low_q <= floor_i && switch_end_i <= high_q;
      floor_valid_q <= floor_valid_i;
    end
  end

  assign covered_o = covered_q && floor_valid_q && floor_valid_i && settle_q == '0;
  assign busy_o = busy_q;
  assign tokens_o = slots_q;
  assign read_request_o = request_q && !parked_i;
  assign read_index_o = read_index_q;
  assign read_count_o = read_count_q;

  // Checks
  `FN_ASSERT(window_ordered_a, settle_q == '0 |-> low_q <= high_q)
  `FN_ASSERT(window_fits_a, settle_q == '0 |-> high_q - low_q <= pos_t'(DraftSlots))
  `FN_ASSERT(issued_only_requested_a, read_issued_i |-> request_q)
  `FN_ASSERT(done_only_busy_a, read_done_i |-> busy_q && !request_q)
  `FN_ASSERT(read_count_range_a,
             request_q |-> read_count_q >= 4'd1 && read_count_q <= 4'(TokenLanes))
  `FN_ASSERT(append_not_reading_a, append |-> !read_done_i)
  `FN_ASSERT(read_errors_bound_a, read_errors_q <= HistRetryW'(HistReadRetries))
  `FN_ASSERT(held_not_busy_a, held_q |-> !request_q)
  `FN_ASSERT(parked_no_read_a, parked_i |-> !read_issued_i)
  `FN_ASSERT(parked_withdrawn_a, parked_i |=> !request_q)
  `FN_COVER(read_fault_c, read_fault_o)
  `FN_COVER(parked_withdraw_c, parked_i && request_q)

endmodule
