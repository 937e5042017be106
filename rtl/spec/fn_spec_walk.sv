// Path walk of a verify that carries a tree or pending tokens. The target's token T(x) at node x
// sits in lane r + x, behind the r pending lanes. A node is chosen when its token equals the
// target's token at its parent and no lower-numbered sibling's does, and it is accepted when it
// and every ancestor are chosen, which turns the walk from the root into one AND per node. The
// accepted nodes then line up by depth, and the tokens to commit are the target's tokens along
// that path, T(root) first and the bonus last.

`include "fn_assert.svh"

module fn_spec_walk
  import fn_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         start_i,
    input logic        [  PendingW-1:0] pending_i,
    input walk_shape_t                  shape_i,
    input token_t      [TokenLanes-1:0] step_ids_i,
    input token_t      [TokenLanes-1:0] results_i,

    output logic                    done_o,
    output logic   [           3:0] accepted_o,
    output logic   [           3:0] main_o,
    output token_t [TokenLanes-1:0] path_o
);

  localparam int unsigned Nodes = MaxTreeNodes;

  // Stage 1: node tokens and target tokens, shifted past the pending lanes
  logic valid1_q;
  token_t [Nodes:1] node_tokens1_q;
  token_t [Nodes:0] target1_q;
  walk_shape_t shape1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      shape1_q <= shape_i;
      for (int node = 0; node <= Nodes; node++) begin
        target1_q[node] <= results_i[3'(node)+pending_i];
      end
      for (int node = 1; node <= Nodes; node++) begin
        node_tokens1_q[node] <= step_ids_i[3'(node)+pending_i];
      end
    end
  end

  // Stage 2: match of each node against the target's token at its parent, and its siblings
  logic valid2_q;
  logic [Nodes:1] match2_q;
  logic [Nodes:1][Nodes:1] earlier_siblings2_q;
  token_t [Nodes:0] target2_q;
  walk_shape_t shape2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      for (int node = 1; node <= Nodes; node++) begin
        match2_q[node] <= shape1_q.valid[node]
            && node_tokens1_q[node] == target1_q[shape1_q.parent[node]];
        for (int other = 1; other <= Nodes; other++) begin
          earlier_siblings2_q[node][other] <= other < node && shape1_q.valid[other]
              && shape1_q.parent[other] == shape1_q.parent[node];
        end
      end
      target2_q <= target1_q;
      shape2_q  <= shape1_q;
    end
  end

  // Stage 3: a node is on the path when it and all its ancestors are chosen
  logic valid3_q;
  logic [Nodes:1] chosen;
  logic [Nodes:1] path3_q;
  token_t [Nodes:0] target3_q;
  /* verilator lint_off UNUSEDSIGNAL */
  walk_shape_t shape3_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  // Children whose tokens are equal can match together, and only the lowest-numbered is taken
  always_comb begin
    for (int node = 1; node <= Nodes; node++) begin
      chosen[node] = match2_q[node] && (match2_q & earlier_siblings2_q[node]) == '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      for (int node = 1; node <= Nodes; node++) begin
        path3_q[node] <= shape2_q.valid[node] && &(chosen | ~shape2_q.ancestors[node]);
      end
      target3_q <= target2_q;
      shape3_q  <= shape2_q;
    end
  end

  // Stage 4: path length, its main-chain prefix and the node at each depth
  logic valid4_q;
  logic [3:0] accepted4_q;
  logic [3:0] main4_q;
  logic [Nodes:1][NodeW-1:0] at_depth4_q;
  token_t [Nodes:0] target4_q;

  logic [3:0] accepted, main_count;
  logic [Nodes:1][NodeW-1:0] at_depth;

  always_comb begin
    accepted   = '0;
    main_count = '0;
    at_depth   = '0;
    for (int node = 1; node <= Nodes; node++) begin
      accepted   = accepted + 4'(path3_q[node]);
      main_count = main_count + 4'(path3_q[node] && shape3_q.main[node]);
    end
    for (int depth = 1; depth <= Nodes; depth++) begin
      for (int node = 1; node <= Nodes; node++) begin
        if (path3_q[node] && shape3_q.depth[node] == NodeW'(depth)) begin
          at_depth[depth] = at_depth[depth] | NodeW'(node);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      accepted4_q <= accepted;
      main4_q <= main_count;
      at_depth4_q <= at_depth;
      target4_q <= target3_q;
    end
  end

  // Stage 5: target tokens along the path
  logic valid5_q;
  logic [3:0] accepted5_q;
  logic [3:0] main5_q;
  token_t [TokenLanes-1:0] path5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      accepted5_q <= accepted4_q;
      main5_q <= main4_q;
      path5_q[0] <= target4_q[0];
      for (int depth = 1; depth < TokenLanes; depth++) begin
        path5_q[depth] <= target4_q[at_depth4_q[depth]];
      end
    end
  end

  assign done_o = valid5_q;
  assign accepted_o = accepted5_q;
  assign main_o = main5_q;
  assign path_o = path5_q;

  // Checks
  logic [Nodes:1] path_broken;
  logic [Nodes:1] depth_shared;

  always_comb begin
    for (int node = 1; node <= Nodes; node++) begin
      path_broken[node] = path3_q[node] && shape3_q.parent[node] != '0
          && !path3_q[shape3_q.parent[node]];
      depth_shared[node] = 1'b0;
      for (int other = 1; other < node; other++) begin
        if (path3_q[node] && path3_q[other] && shape3_q.depth[other] == shape3_q.depth[node]) begin
          depth_shared[node] = 1'b1;
        end
      end
    end
  end

  `FN_ASSERT(start_spacing_a, start_i |-> !valid1_q && !valid2_q && !valid3_q && !valid4_q)
  `FN_ASSERT(fits_lanes_a, start_i |-> 4'(pending_i) + 4'($countones(shape_i.valid)
                           ) < 4'(TokenLanes))
  `FN_ASSERT(path_chain_a, valid3_q |-> path_broken == '0)
  `FN_ASSERT(path_one_per_depth_a, valid3_q |-> depth_shared == '0)
  `FN_ASSERT(main_prefix_a, valid4_q |-> main4_q <= accepted4_q)

endmodule
