// Tree of tree mode: the shape held from the plan of the level-0 step until the verify commits,
// the tokens of the nodes, and the level steps and verify built from them. Everything the steps
// need is derived from the held shape by registers that iterate once per cycle (depths and
// ancestor sets follow the parent links one level a cycle), so a settle count stands in for the
// longest chain before anything is offered. A level step fills the tokens of the children of its
// lanes from the draft's ranks when it retires.

`include "fn_assert.svh"

module fn_spec_tree
  import fn_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        start_i,
    input tree_shape_t shape_i,
    // The run state, the status and the step information are shared types, of which the tree
    // reads some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input run_state_t  run_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input pos_t        draft_floor_i,

    // Draft plans, launches and results
    input logic                                                  begin_i,
    input logic            [           3:0]                      begin_tokens_i,
    input logic                                                  switch_i,
    input logic                                                  level_plan_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_step_state_t                                       draft_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                  abort_i,
    input logic                                                  retire_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input step_info_t                                            run_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                  result_valid_i,
    input token_t          [TokenLanes-1:0][TreeMaxChildren-1:0] ranks_i,

    // Commit of the verify
    input logic commit_apply_i,
    input logic commit_tree_i,

    output tree_plan_t  plan_o,
    output walk_shape_t shape_o
);

  localparam int unsigned Nodes = MaxTreeNodes;
  localparam int unsigned SettleCapture = 13;
  localparam int unsigned SettleStep = 2;
  localparam int unsigned RankW = $clog2(TreeMaxChildren);

  tree_phase_e phase_d, phase_q;
  logic [3:0] settle_d, settle_q;
  logic [NodeW-1:0] level_d, level_q;
  logic level_planned_d, level_planned_q;
  logic fill_due_d, fill_due_q;

  // Held shape and the place of the root
  logic [Nodes:1][NodeW-1:0] parent_q;
  logic [Nodes:1] valid_q;
  pos_t root_q;
  logic [NodeW-1:0] root_lane_q;
  token_t [Nodes:1] tokens_q;
  token_t [TokenLanes-1:0][TreeMaxChildren-1:0] ranks_q;

  // Trim to 7 - r nodes
  logic [NodeW-1:0] nodes_kept;
  logic [NodeW-1:0] room;

  assign room = NodeW'(MaxTreeNodes) - NodeW'(run_i.pending);
  assign nodes_kept = shape_i.nodes == '0 ? NodeW'(1)
      : (shape_i.nodes > room ? room : shape_i.nodes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (begin_i) begin
      for (int node = 1; node <= Nodes; node++) begin
        valid_q[node] <= NodeW'(node) <= nodes_kept;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (begin_i) begin
      parent_q <= shape_i.parent;
      root_q <= run_i.committed;
      root_lane_q <= NodeW'(begin_tokens_i - 4'd1);
    end
  end

  // Depths, ancestor sets and the main chain, one parent link a cycle
  logic [Nodes:0][NodeW-1:0] depth_q;
  logic [Nodes:0][Nodes:0] ancestors_q;
  logic [Nodes:1] main_q;

  always_ff @(posedge clk_i) begin
    depth_q[0] <= '0;
    ancestors_q[0] <= (Nodes + 1)'(1);
    for (int node = 1; node <= Nodes; node++) begin
      depth_q[node] <= valid_q[node] ? depth_q[parent_q[node]] + NodeW'(1) : '0;
      ancestors_q[node] <= valid_q[node] ? ancestors_q[parent_q[node]] | ((Nodes + 1)'(1) << node)
          : '0;
      main_q[node] <= valid_q[node] && parent_q[node] == NodeW'(node - 1)
          && (node == 1 || main_q[node-1]);
    end
  end

  // Children, ranks, height and the slots of the level steps. The level steps put the nodes
  // with children after the root, ordered by depth and then index. Each term is formed from the
  // registers of the terms it needs, so the whole set settles a few cycles after the depths.
  logic [Nodes:0] children_d, children_q;
  logic [Nodes:1][RankW-1:0] rank_d, rank_q;
  logic [NodeW-1:0] height_d, height_q;
  logic [Nodes:0][NodeW-1:0] slot_d, slot_q;
  logic [Nodes:0][NodeW-1:0] level_base_d, level_base_q;
  logic [Nodes:0][NodeW-1:0] level_count_d, level_count_q;
  logic [Nodes:0][NodeW-1:0] slot_node_d, slot_node_q;
  logic [Nodes:1][NodeW-1:0] source_lane_d, source_lane_q;

  always_comb begin
    for (int node = 0; node <= Nodes; node++) begin
      children_d[node] = 1'b0;
      for (int child = 1; child <= Nodes; child++) begin
        if (valid_q[child] && parent_q[child] == NodeW'(node)) children_d[node] = 1'b1;
      end
    end

    height_d = '0;
    for (int node = 1; node <= Nodes; node++) begin
      rank_d[node] = '0;
      for (int other = 1; other < node; other++) begin
        if (valid_q[other] && parent_q[other] == parent_q[node]) rank_d[node] += RankW'(1);
      end
      if (valid_q[node] && depth_q[node] > height_d) height_d = depth_q[node];
    end

    slot_d[0] = '0;
    for (int node = 1; node <= Nodes; node++) begin
      slot_d[node] = NodeW'(1);
      for (int other = 1; other <= Nodes; other++) begin
        if (children_q[other] && (depth_q[other] < depth_q[node]
            || (depth_q[other] == depth_q[node] && other < node))) begin
          slot_d[node] += NodeW'(1);
        end
      end
    end

    level_base_d[0]  = '0;
    level_count_d[0] = '0;
    for (int level = 1; level <= Nodes; level++) begin
      level_base_d[level]  = NodeW'(1);
      level_count_d[level] = '0;
      for (int node = 1; node <= Nodes; node++) begin
        if (children_q[node] && depth_q[node] < NodeW'(level)) level_base_d[level] += NodeW'(1);
        if (children_q[node] && depth_q[node] == NodeW'(level)) level_count_d[level] += NodeW'(1);
      end
    end

    slot_node_d[0] = '0;
    for (int slot = 1; slot <= Nodes; slot++) begin
      slot_node_d[slot] = '0;
      for (int node = 1; node <= Nodes; node++) begin
        if (children_q[node] && slot_q[node] == NodeW'(slot)) slot_node_d[slot] = NodeW'(node);
      end
    end

    for (int node = 1; node <= Nodes; node++) begin
      if (parent_q[node] == '0) begin
        source_lane_d[node] = root_lane_q;
      end else begin
        source_lane_d[node] = slot_q[parent_q[node]] - level_base_q[depth_q[parent_q[node]]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    children_q <= children_d;
    rank_q <= rank_d;
    height_q <= height_d;
    slot_q <= slot_d;
    level_base_q <= level_base_d;
    level_count_q <= level_count_d;
    slot_node_q <= slot_node_d;
    source_lane_q <= source_lane_d;
  end

  // Ranks of the draft's last result
  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      ranks_q <= ranks_i;
    end
  end

  // Level step of the current level
  step_t level_step_q;
  step_info_t level_info_q;
  logic [TokenLanes-1:0][NodeW-1:0] lane_node;
  logic [NodeW-1:0] level_count;

  always_comb begin
    level_count = level_count_q[level_q];
    for (int lane = 0; lane < TokenLanes; lane++) begin
      lane_node[lane] = '0;
      if (NodeW'(lane) < level_count && lane < Nodes) begin
        lane_node[lane] = slot_node_q[level_base_q[level_q]+NodeW'(lane)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    level_step_q <= '0;
    level_step_q.tokens <= 4'(level_count);
    level_step_q.position <= root_q + pos_t'(level_base_q[level_q]);
    level_step_q.floor <= draft_floor_i;
    level_step_q.region.base <= root_q;
    for (int lane = 0; lane < TokenLanes; lane++) begin
      if (NodeW'(lane) < level_count && lane < Nodes) begin
        level_step_q.token_ids[lane] <= tokens_q[lane_node[lane]];
        level_step_q.region.lane_offset[lane] <= level_q;
        level_step_q.region.visible[lane][0] <= 1'b1;
        for (int slot = 1; slot < TokenLanes; slot++) begin
          level_step_q.region.visible[lane][slot] <= slot_node_q[slot] != '0
              && ancestors_q[lane_node[lane]][slot_node_q[slot]];
        end
      end
    end
    for (int slot = 1; slot < TokenLanes; slot++) begin
      level_step_q.region.slot_offset[slot] <= depth_q[slot_node_q[slot]];
    end
    level_info_q <= '0;
    level_info_q.kind <= StepDraft;
    level_info_q.tree <= 1'b1;
    level_info_q.level <= level_q;
    level_info_q.finish <= root_q + pos_t'(1);
  end

  // Verify of the whole tree behind the pending tokens
  step_t verify_step_q;
  step_info_t verify_info_q;
  logic [NodeW-1:0] node_count;

  // Node of each lane behind the pending lanes and the root. Lanes at or before the root give
  // node 0, which is never valid.
  logic [TokenLanes-1:0][NodeW-1:0] node_of_lane;

  always_comb begin
    for (int lane = 0; lane < TokenLanes; lane++) begin
      node_of_lane[lane] = NodeW'(unsigned'(lane)) - NodeW'(run_i.pending);
    end
  end

  always_comb begin
    node_count = '0;
    for (int node = 1; node <= Nodes; node++) begin
      node_count = node_count + NodeW'(valid_q[node]);
    end
  end

  always_ff @(posedge clk_i) begin
    verify_step_q <= '0;
    verify_step_q.position <= run_i.kv_length;
    verify_step_q.tokens <= 4'(run_i.pending) + 4'(node_count) + 4'd1;
    verify_step_q.region.base <= run_i.kv_length;
    for (int lane = 0; lane < TokenLanes; lane++) begin
      if (lane < int'(run_i.pending)) begin
        verify_step_q.token_ids[lane] <= run_i.pending_tokens[lane];
        verify_step_q.region.lane_offset[lane] <= LaneOffsetW'(lane);
        verify_step_q.region.slot_offset[lane] <= LaneOffsetW'(lane);
        for (int slot = 0; slot <= lane; slot++) begin
          verify_step_q.region.visible[lane][slot] <= 1'b1;
        end
      end else if (lane == int'(run_i.pending)) begin
        verify_step_q.token_ids[lane] <= run_i.last_token;
        verify_step_q.region.lane_offset[lane] <= LaneOffsetW'(lane);
        verify_step_q.region.slot_offset[lane] <= LaneOffsetW'(lane);
        for (int slot = 0; slot <= lane; slot++) begin
          verify_step_q.region.visible[lane][slot] <= 1'b1;
        end
      end else if (valid_q[node_of_lane[lane]]) begin
        verify_step_q.token_ids[lane] <= tokens_q[node_of_lane[lane]];
        verify_step_q.region.lane_offset[lane] <= LaneOffsetW'(run_i.pending)
            + LaneOffsetW'(depth_q[node_of_lane[lane]]);
        verify_step_q.region.slot_offset[lane] <= LaneOffsetW'(run_i.pending)
            + LaneOffsetW'(depth_q[node_of_lane[lane]]);
        for (int slot = 0; slot < TokenLanes; slot++) begin
          if (slot <= int'(run_i.pending)) begin
            verify_step_q.region.visible[lane][slot] <= 1'b1;
          end else begin
            verify_step_q.region.visible[lane][slot] <=
                ancestors_q[node_of_lane[lane]][node_of_lane[slot]];
          end
        end
      end
    end
    verify_info_q <= '0;
    verify_info_q.kind <= StepDecode;
    verify_info_q.tree <= 1'b1;
    verify_info_q.depth <= DepthW'(node_count);
    verify_info_q.pending <= run_i.pending;
  end

  // Phases
  logic lost, drop, fill;
  logic [NodeW-1:0] next_level;

  assign lost = level_planned_q && draft_status_i.plan == PlanIdle && !draft_status_i.busy;
  // A commit while the tree drafts comes from a target step that ran while the draft was down,
  // and moves the root. A program switch that becomes pending after the level-0 launch does not
  // drop the tree, which keeps its program until its verify commits. A load that completes
  // between the level-0 plan and its launch is taken by that launch, which then runs the new
  // program with the old floor, so the tree is dropped and started again after the floor moves.
  assign drop = phase_q == TreeDraft && (abort_i || draft_status_i.parked
      || draft_status_i.aborted || lost || commit_apply_i || switch_i);
  assign fill = phase_q == TreeDraft && fill_due_q && settle_q == '0;
  assign next_level = level_q + NodeW'(1);

  always_comb begin
    phase_d = phase_q;
    settle_d = settle_q == '0 ? '0 : settle_q - 4'd1;
    level_d = level_q;
    level_planned_d = level_planned_q;
    fill_due_d = fill_due_q;

    if (begin_i) begin
      phase_d = TreeDraft;
      settle_d = 4'(SettleCapture);
      level_d = '0;
      level_planned_d = 1'b1;
      fill_due_d = 1'b0;
    end

    if (level_plan_i) begin
      level_planned_d = 1'b1;
    end

    if (phase_q == TreeDraft && retire_i && run_info_i.tree && run_info_i.level == level_q) begin
      level_planned_d = 1'b0;
      fill_due_d = 1'b1;
    end

    if (fill) begin
      fill_due_d = 1'b0;
      settle_d   = 4'(SettleStep);
      if (next_level == height_q) begin
        phase_d = TreeVerify;
      end else begin
        level_d = next_level;
      end
    end

    if (drop) begin
      phase_d = TreeIdle;
      level_planned_d = 1'b0;
      fill_due_d = 1'b0;
    end

    if (phase_q == TreeVerify && commit_apply_i && commit_tree_i) begin
      phase_d = TreeIdle;
    end

    if (start_i) begin
      phase_d = TreeIdle;
      level_planned_d = 1'b0;
      fill_due_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= TreeIdle;
      settle_q <= '0;
      level_q <= '0;
      level_planned_q <= 1'b0;
      fill_due_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      settle_q <= settle_d;
      level_q <= level_d;
      level_planned_q <= level_planned_d;
      fill_due_q <= fill_due_d;
    end
  end

  // Node tokens: the children of each lane of the retired level take its ranks in index order
  always_ff @(posedge clk_i) begin
    if (fill) begin
      for (int node = 1; node <= Nodes; node++) begin
        if (valid_q[node] && depth_q[node] == next_level) begin
          tokens_q[node] <= ranks_q[source_lane_q[node]][rank_q[node]];
        end
      end
    end
  end

  assign plan_o.active = phase_q != TreeIdle;
  assign plan_o.level_ready = phase_q == TreeDraft && level_q != '0 && !level_planned_q
      && !fill_due_q && settle_q == '0;
  assign plan_o.level_step = level_step_q;
  assign plan_o.level_info = level_info_q;
  assign plan_o.verify_ready = phase_q == TreeVerify && settle_q == '0;
  assign plan_o.verify_step = verify_step_q;
  assign plan_o.verify_info = verify_info_q;

  always_comb begin
    shape_o = '0;
    shape_o.valid = valid_q;
    shape_o.parent = parent_q;
    shape_o.main = main_q;
    for (int node = 1; node <= Nodes; node++) begin
      shape_o.depth[node] = depth_q[node];
      shape_o.ancestors[node] = ancestors_q[node][Nodes:1];
    end
  end

  // Checks
  `FN_ASSERT(begin_only_idle_a, begin_i |-> phase_q == TreeIdle)
  `FN_ASSERT(begin_fits_a, begin_i |-> begin_tokens_i >= 4'd1 && begin_tokens_i <= 4'(TokenLanes))
  `FN_ASSERT(level_plan_ready_a, level_plan_i |-> plan_o.level_ready)
  `FN_ASSERT(verify_fits_a, plan_o.verify_ready |-> verify_step_q.tokens <= 4'(TokenLanes))
  `FN_ASSERT(legal_parents_a, begin_i |-> shape_i.parent[1] == '0)
  `FN_ASSERT(switch_only_at_level_zero_a, switch_i && phase_q == TreeDraft |-> level_q == '0)

endmodule
