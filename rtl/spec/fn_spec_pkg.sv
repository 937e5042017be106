// Types shared by the parts of the speculation controller

package fn_spec_pkg;

  import fn_pkg::*;

  localparam int unsigned Target = 0;
  localparam int unsigned Draft = 1;
  localparam int unsigned DepthW = 3;
  localparam int unsigned AheadW = 5;

  // Draft tokens are kept by history entry modulo 16, which covers the drafts of the round being
  // verified, its bonus guess and the next round (at most 7 + 1 + 7 entries above Lt)
  localparam int unsigned DraftSlots = 16;
  localparam int unsigned DraftSlotW = 4;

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
  } commit_rec_t;

  // Committed state of the run, as the planners see it
  typedef struct packed {
    logic   active;
    logic   stopping;
    logic   prompt_done;
    pos_t   committed;
    token_t last_token;
  } run_state_t;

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

  function automatic client_e read_client(int unsigned ctx);
    return ctx == Target ? ClientTarget : ClientDraft;
  endfunction

endpackage
