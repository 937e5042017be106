// Verification of a retired target step and the size of its commit.
// Three stages: the prefix match and the candidate tokens, then the cut for MAX_TOKENS and EOS,
// then the new lengths. The controller holds one target step at a time, so the inputs stay
// valid for the whole pass. A verify with a tree or with pending tokens comes with its path
// already walked, and its committed tokens past the main chain become the new pending tokens.

`include "fn_assert.svh"

module fn_spec_commit
  import fn_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    start_i,
    input logic                    prompt_i,
    input pos_t                    position_i,
    input logic   [           3:0] tokens_i,
    input logic   [           2:0] depth_i,
    input token_t [TokenLanes-1:0] step_ids_i,
    input token_t [TokenLanes-1:0] results_i,
    input logic   [          31:0] max_tokens_i,
    input logic   [          31:0] generated_i,
    input logic                    eos_enable_i,
    input token_t                  eos_id_i,

    // Walked path, with the entry of the root c
    input logic                    walk_i,
    input pos_t                    root_i,
    input logic   [           3:0] walk_accepted_i,
    input logic   [           3:0] walk_main_i,
    input token_t [TokenLanes-1:0] walk_path_i,

    output logic                    done_o,
    output logic   [           3:0] accepted_o,
    output logic   [           3:0] count_o,
    output token_t [TokenLanes-1:0] tokens_o,
    output pos_t                    entry_o,
    output pos_t                    committed_o,
    output logic   [          31:0] generated_o,
    output token_t                  last_o,
    output logic                    stop_o,
    output pos_t                    kv_length_o,
    output logic   [  PendingW-1:0] pending_o,
    output token_t [MaxPending-1:0] pending_tokens_o
);

  // Stage 1: match and candidates
  logic valid1_q;
  logic [3:0] accepted1_q;
  token_t [TokenLanes-1:0] candidates1_q;
  logic [TokenLanes-1:0] eos1_q;
  logic unlimited1_q;
  logic [32:0] remaining1_q;
  pos_t entry1_q;
  pos_t base1_q;
  logic [31:0] generated1_q;
  logic [3:0] main1_q;

  logic [3:0] accepted;
  token_t [TokenLanes-1:0] candidates;

  // Draft i sits in step lane i and is checked against the result of lane i - 1
  always_comb begin
    accepted = '0;
    for (int lane = 1; lane < TokenLanes; lane++) begin
      if (4'(lane) <= 4'(depth_i) && accepted == 4'(lane - 1)
          && step_ids_i[lane] == results_i[lane-1]) begin
        accepted = 4'(lane);
      end
    end
    if (prompt_i) begin
      accepted = '0;
    end

    candidates = results_i;
    if (prompt_i) begin
      candidates[0] = results_i[tokens_i[2:0]-3'd1];
    end
    if (walk_i) begin
      accepted   = walk_accepted_i;
      candidates = walk_path_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      accepted1_q   <= accepted;
      candidates1_q <= candidates;
      for (int lane = 0; lane < TokenLanes; lane++) begin
        eos1_q[lane] <= eos_enable_i && candidates[lane] == eos_id_i;
      end
      unlimited1_q <= max_tokens_i == '0;
      remaining1_q <= {1'b0, max_tokens_i} - {1'b0, generated_i};
      entry1_q <= (walk_i ? root_i : position_i) + (prompt_i ? pos_t'(tokens_i) : pos_t'(1));
      base1_q <= prompt_i ? position_i + pos_t'(tokens_i) - pos_t'(1)
          : (walk_i ? root_i : position_i);
      generated1_q <= generated_i;
      main1_q <= walk_i ? walk_main_i : accepted;
    end
  end

  // Stage 2: cut
  logic valid2_q;
  logic [3:0] accepted2_q;
  logic [3:0] count2_q;
  token_t [TokenLanes-1:0] candidates2_q;
  pos_t entry2_q;
  pos_t base2_q;
  logic [31:0] generated2_q;
  logic stop2_q;
  logic [3:0] kept2_q;
  logic [2:0] main_kept;

  logic [3:0] offered, room, eos_cut, count;
  logic limit_hit, eos_found, eos_hit;

  always_comb begin
    offered = accepted1_q + 4'd1;

    if (unlimited1_q) begin
      room = 4'(TokenLanes);
    end else if (remaining1_q[32] || remaining1_q == '0) begin
      room = '0;
    end else if (remaining1_q < 33'(TokenLanes)) begin
      room = remaining1_q[3:0];
    end else begin
      room = 4'(TokenLanes);
    end

    eos_cut = 4'(TokenLanes);
    for (int lane = TokenLanes - 1; lane >= 0; lane--) begin
      if (eos1_q[lane]) begin
        eos_cut = 4'(lane + 1);
      end
    end
    eos_found = eos1_q != '0;

    count = offered;
    if (room < count) count = room;
    if (eos_cut < count) count = eos_cut;

    limit_hit = !unlimited1_q && (remaining1_q[32] || remaining1_q <= 33'(count));
    eos_hit   = eos_found && eos_cut <= count;

    // Committed tokens ahead of c that have a KV entry: the main-chain part of the cut path
    if (count == '0) begin
      main_kept = '0;
    end else if (main1_q < count - 4'd1) begin
      main_kept = main1_q[2:0];
    end else begin
      main_kept = 3'(count - 4'd1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      accepted2_q <= accepted1_q;
      count2_q <= count;
      candidates2_q <= candidates1_q;
      entry2_q <= entry1_q;
      base2_q <= base1_q;
      generated2_q <= generated1_q;
      stop2_q <= limit_hit || eos_hit;
      kept2_q <= 4'(main_kept) + 4'd1;
    end
  end

  // Stage 3: lengths
  logic valid3_q;
  logic [3:0] accepted3_q;
  logic [3:0] count3_q;
  token_t [TokenLanes-1:0] candidates3_q;
  pos_t entry3_q;
  pos_t committed3_q;
  logic [31:0] generated3_q;
  token_t last3_q;
  logic stop3_q;
  pos_t kv_length3_q;
  logic [PendingW-1:0] pending3_q;
  token_t [MaxPending-1:0] pending_tokens3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      accepted3_q <= accepted2_q;
      count3_q <= count2_q;
      candidates3_q <= candidates2_q;
      entry3_q <= entry2_q;
      committed3_q <= base2_q + pos_t'(count2_q);
      generated3_q <= generated2_q + 32'(count2_q);
      last3_q <= candidates2_q[count2_q[2:0]-3'd1];
      stop3_q <= stop2_q;
      kv_length3_q <= base2_q + pos_t'(kept2_q);
      pending3_q <= count2_q == '0 ? '0 : PendingW'(count2_q - kept2_q);
      for (int slot = 0; slot < MaxPending; slot++) begin
        pending_tokens3_q[slot] <= candidates2_q[3'(kept2_q-4'd1)+3'(slot)];
      end
    end
  end

  assign done_o = valid3_q;
  assign accepted_o = accepted3_q;
  assign count_o = count3_q;
  assign tokens_o = candidates3_q;
  assign entry_o = entry3_q;
  assign committed_o = committed3_q;
  assign generated_o = generated3_q;
  assign last_o = last3_q;
  assign stop_o = stop3_q;
  assign kv_length_o = kv_length3_q;
  assign pending_o = pending3_q;
  assign pending_tokens_o = pending_tokens3_q;

  // Checks
  `FN_ASSERT(start_spacing_a, start_i |-> !valid1_q && !valid2_q)
  `FN_ASSERT(tokens_range_a, start_i |-> tokens_i >= 4'd1 && tokens_i <= 4'(TokenLanes))
  `FN_ASSERT(depth_fits_a, start_i && !prompt_i |-> 4'(depth_i) < tokens_i)
  `FN_ASSERT(count_bound_a, valid2_q |-> count2_q <= accepted2_q + 4'd1)

endmodule
