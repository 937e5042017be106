// Types shared by the parts of the speculation controller

package fn_spec_pkg;

  import fn_pkg::*;

  localparam int unsigned Target = 0;
  localparam int unsigned Draft = 1;
  localparam int unsigned DepthW = 3;
  localparam int unsigned AheadW = 5;

  // Pending tokens: accepted tree nodes off the main chain, which have no target KV entry yet
  localparam int unsigned MaxPending = MaxTreeNodes - 1;
  localparam int unsigned PendingW = 3;
  localparam int unsigned NodeW = 3;

  // Draft tokens are kept by history entry modulo 16, which covers the drafts of the round being
  // verified, its bonus guess and the next round (at most 7 + 1 + 7 entries above Lt)
  localparam int unsigned DraftSlots = 16;
  localparam int unsigned DraftSlotW = 4;

  // A failed token-history read is issued again this many times, and the next failure faults
  localparam int unsigned HistReadRetries = 2;
  localparam int unsigned HistRetryW = 2;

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
    ClientDraft,
    ClientWindow
  } client_e;

  // What the controller keeps about a planned or running step besides its launch parameters
  typedef struct packed {
    step_kind_e kind;
    logic last_prompt;
    logic parallel;
    logic switch_bank;
    logic [DepthW-1:0] depth;
    pos_t finish;
    logic tree;
    logic [NodeW-1:0] level;
    logic [PendingW-1:0] pending;
  } step_info_t;

  typedef struct packed {
    logic [3:0] accepted;
    logic parallel;
    logic full;
    logic [DepthW-1:0] depth;
    logic [3:0] count;
    token_t [TokenLanes-1:0] tokens;
    pos_t entry;
    pos_t committed;
    logic [31:0] generated;
    token_t last;
    logic stop;
    logic tree;
    pos_t kv_length;
    logic [PendingW-1:0] pending;
    token_t [MaxPending-1:0] pending_tokens;
  } commit_rec_t;

  // Committed state of the run, as the planners see it. committed is the entry of the next input
  // c, which is the target's KV length plus the pending tokens.
  typedef struct packed {
    logic active;
    logic stopping;
    logic prompt_done;
    pos_t committed;
    token_t last_token;
    pos_t kv_length;
    logic [PendingW-1:0] pending;
    token_t [MaxPending-1:0] pending_tokens;
  } run_state_t;

  // Tree of the verify, as the path walk needs it: nodes 1 to 7 with their parents, depths,
  // ancestor sets (self included, root left out) and main-chain flags
  typedef struct packed {
    logic [MaxTreeNodes:1] valid;
    logic [MaxTreeNodes:1][NodeW-1:0] parent;
    logic [MaxTreeNodes:1][NodeW-1:0] depth;
    logic [MaxTreeNodes:1][MaxTreeNodes:1] ancestors;
    logic [MaxTreeNodes:1] main;
  } walk_shape_t;

  typedef enum logic [1:0] {
    TreeIdle,
    TreeDraft,
    TreeVerify
  } tree_phase_e;

  // What the tree offers the planner: the level step of the draft and the verify of the target
  typedef struct packed {
    logic active;
    logic level_ready;
    step_t level_step;
    step_info_t level_info;
    logic verify_ready;
    step_t verify_step;
    step_info_t verify_info;
  } tree_plan_t;

  // Draft chain: the valid length, the drafted tokens above Lt, the round being drafted or
  // verified at Lt (front) and, in adaptive parallel mode, the round after it (next)
  typedef struct packed {
    pos_t length;
    pos_t floor;
    token_t [DraftSlots-1:0] tokens;
    logic front_active;
    logic [DepthW-1:0] front_depth;
    logic next_active;
    logic [DepthW-1:0] next_depth;
    logic stale;
    logic switch_pending;
    logic floor_due;
  } draft_state_t;

  // Plan and run state of one context
  typedef struct packed {
    plan_e plan;
    logic  busy;
    logic  aborted;
    logic  squashing;
    logic  parked;
  } ctx_step_state_t;

  // Next step of one context, offered by the planner
  typedef struct packed {
    logic read;
    logic launch;
    logic relaunch_allowed;
    step_info_t info;
    step_t step;
  } plan_req_t;

  // Stochastic race: five Threefry evaluations serve the eight entries of a beat, whose first
  // entry may be odd, and each noise lane turns one output word into FP32 Gumbel noise
  localparam int unsigned RaceEvals = TokenLanes / 2 + 1;
  localparam int unsigned ThreefryStages = 10;
  localparam int unsigned NoiseStages = 13;
  localparam int unsigned RaceCountStages = 1;
  localparam int unsigned RaceNoiseDone = RaceCountStages + ThreefryStages + NoiseStages;
  localparam int unsigned RaceLatency = RaceNoiseDone + fn_fp_pkg::FP32_ADD_LATENCY;
  localparam int unsigned RaceLogitDelay = RaceNoiseDone - fn_fp_pkg::FP32_MUL_LATENCY;

  typedef logic [31:0] draw_t;

  typedef struct packed {
    draw_t x1;
    draw_t x0;
  } draw_pair_t;

  // Key words k0 to k2, and the sums k[(s + 1) mod 3] + s that injection s = 1 to 5 adds to x1,
  // formed once per run so that no stage of the generator adds three terms
  localparam int unsigned ThreefryInjections = 5;

  typedef struct packed {
    draw_t [ThreefryInjections:1] tweak;
    draw_t [2:0] words;
  } threefry_key_t;

  // A chain of depth d as a tree, for verifies that carry pending tokens
  function automatic walk_shape_t chain_shape(logic [DepthW-1:0] depth);
    walk_shape_t shape;
    shape = '0;
    for (int node = 1; node <= MaxTreeNodes; node++) begin
      shape.valid[node]  = node <= int'(depth);
      shape.parent[node] = NodeW'(node - 1);
      shape.depth[node]  = NodeW'(node);
      shape.main[node]   = node <= int'(depth);
      for (int other = 1; other <= node; other++) begin
        shape.ancestors[node][other] = 1'b1;
      end
    end
    return shape;
  endfunction

  function automatic client_e read_client(int unsigned ctx);
    return ctx == Target ? ClientTarget : ClientDraft;
  endfunction

endpackage
