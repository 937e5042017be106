// Path walk of the speculation controller against the walk rule, on random trees and chains,
// with distinct sibling tokens and with many matching siblings
module tb_fn_spec_walk;

  import fn_pkg::*;
  import fn_spec_pkg::*;

  localparam int Nodes = MaxTreeNodes;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic start;
  logic [PendingW-1:0] pending;
  walk_shape_t shape;
  token_t [TokenLanes-1:0] step_ids, results;
  logic done;
  logic [3:0] accepted, main_count;
  token_t [TokenLanes-1:0] path;

  fn_spec_walk dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (start),
      .pending_i (pending),
      .shape_i   (shape),
      .step_ids_i(step_ids),
      .results_i (results),
      .done_o    (done),
      .accepted_o(accepted),
      .main_o    (main_count),
      .path_o    (path)
  );

  int errors = 0;
  int cases;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Shapes
  typedef enum {
    ShapeRandom,
    ShapeChain,
    ShapeWide,
    ShapeDeep,
    ShapeSideParents,
    ShapeFan
  } shape_kind_e;

  // Node tokens: distinct among siblings, drawn from 0 to 2, or two or more siblings that share
  // the target's token at their parent
  typedef enum {
    TokensDistinct,
    TokensTiny,
    TokensShared
  } tokens_kind_e;

  int parent[Nodes+1];
  int count;

  // Children among the nodes below a bound, so that parents not yet drawn do not count
  function automatic int children_of(int node, int below);
    int total;
    total = 0;
    for (int child = 1; child < below; child++) if (parent[child] == node) total++;
    return total;
  endfunction

  // A parent from lowest to node - 1 that has room for one more child
  function automatic int free_parent(int node, int lowest);
    int pick;
    bit full;
    do begin
      pick = $urandom_range(node - 1, lowest);
      full = children_of(pick, node) >= 4;
    end while (full);
    return pick;
  endfunction

  function automatic void make_shape(shape_kind_e kind);
    case (kind)
      ShapeChain: begin
        count = $urandom_range(Nodes, 1);
        for (int node = 1; node <= count; node++) parent[node] = node - 1;
      end
      ShapeWide: begin
        // Four children of the root, then leaves under them
        count = $urandom_range(Nodes, 4);
        for (int node = 1; node <= 4; node++) parent[node] = 0;
        for (int node = 5; node <= count; node++) parent[node] = $urandom_range(4, 1);
      end
      ShapeDeep: begin
        // A main chain with one side leaf on some of its nodes
        count = 0;
        while (count < Nodes) begin
          count++;
          parent[count] = count == 1 ? 0 : count - 1;
          if (count < Nodes && $urandom_range(1, 0)) begin
            count++;
            parent[count] = count - 2;
          end
          if ($urandom_range(4, 0) == 0) break;
        end
      end
      ShapeSideParents: begin
        // Side nodes that have children of their own
        count = Nodes;
        parent[1] = 0;
        parent[2] = 0;
        parent[3] = 1;
        parent[4] = 2;
        parent[5] = 2;
        parent[6] = 4;
        parent[7] = $urandom_range(1, 0) ? 5 : 3;
      end
      ShapeFan: begin
        // Two to four children of the root, the rest anywhere
        int fan;
        fan   = $urandom_range(4, 2);
        count = $urandom_range(Nodes, fan);
        for (int node = 1; node <= fan; node++) parent[node] = 0;
        for (int node = fan + 1; node <= count; node++) parent[node] = free_parent(node, 1);
      end
      default: begin
        count = $urandom_range(Nodes, 1);
        parent[1] = 0;
        for (int node = 2; node <= count; node++) parent[node] = free_parent(node, 0);
      end
    endcase
  endfunction

  function automatic int depth_of(int node);
    return node == 0 ? 0 : depth_of(parent[node]) + 1;
  endfunction

  function automatic bit is_ancestor(int ancestor, int node);
    if (node == ancestor) return 1'b1;
    if (node == 0) return 1'b0;
    return is_ancestor(ancestor, parent[node]);
  endfunction

  function automatic int main_chain_end();
    int last;
    last = 0;
    while (last < count && parent[last+1] == last) last++;
    return last;
  endfunction

  // One case
  token_t node_token[Nodes+1];
  token_t target[Nodes+1];
  int expect_path[$];
  int expect_main;
  int pending_count;
  int stat_off_chain = 0;
  int stat_full = 0;
  int stat_pending = 0;
  int stat_root_matches[5] = '{default: 0};
  int stat_deep_matches = 0;

  function automatic int matching_children(int node);
    int total;
    total = 0;
    for (int child = 1; child <= count; child++)
    if (parent[child] == node && node_token[child] == target[node]) total++;
    return total;
  endfunction

  function automatic void make_case(shape_kind_e kind, tokens_kind_e tokens_kind);
    int vocabulary;
    make_shape(kind);
    vocabulary = tokens_kind == TokensTiny ? 3 : $urandom_range(40, 6);
    pending_count = $urandom_range(TokenLanes - 1 - count, 0);

    for (int node = 0; node <= count; node++) begin
      int picks[$];
      for (int child = 1; child <= count; child++)
      if (parent[child] == node) picks.push_back(child);

      case (tokens_kind)
        TokensTiny: begin
          foreach (picks[index]) node_token[picks[index]] = token_t'($urandom_range(2, 0));
          target[node] = token_t'($urandom_range(2, 0));
        end

        TokensShared: begin
          token_t shared;
          shared = token_t'($urandom_range(vocabulary - 1, 0));
          foreach (picks[index]) begin
            do begin
              node_token[picks[index]] = token_t'($urandom_range(vocabulary - 1, 0));
            end while (node_token[picks[index]] == shared);
          end
          if (picks.size() >= 2) begin
            int sharing;
            sharing = $urandom_range(picks.size(), 2);
            picks.shuffle();
            for (int index = 0; index < sharing; index++) node_token[picks[index]] = shared;
          end else if (picks.size() == 1) begin
            node_token[picks[0]] = shared;
          end
          target[node] = $urandom_range(9, 0) < 9 ? shared :
              token_t'($urandom_range(vocabulary - 1, 0));
        end

        default: begin
          // Siblings carry distinct tokens, and the target picks one of them most of the time
          foreach (picks[index]) begin
            bit clash;
            do begin
              node_token[picks[index]] = token_t'($urandom_range(vocabulary - 1, 0));
              clash = 1'b0;
              for (int other = 0; other < index; other++)
              if (node_token[picks[other]] == node_token[picks[index]]) clash = 1'b1;
            end while (clash);
          end
          if (picks.size() != 0 && $urandom_range(9, 0) < 7) begin
            target[node] = node_token[picks[$urandom_range(picks.size()-1, 0)]];
          end else begin
            target[node] = token_t'($urandom_range(vocabulary - 1, 0));
          end
        end
      endcase
    end

    // Walk from the root
    expect_path.delete();
    begin
      int at;
      bit moved;
      at = 0;
      do begin
        moved = 1'b0;
        for (int child = 1; child <= count; child++) begin
          if (!moved && parent[child] == at && node_token[child] == target[at]) begin
            expect_path.push_back(child);
            at = child;
            moved = 1'b1;
          end
        end
      end while (moved);
    end
    expect_main = 0;
    while (expect_main < expect_path.size() && expect_path[expect_main] == expect_main + 1 &&
           expect_main + 1 <= main_chain_end())
    expect_main++;

    // Lanes: pending tokens, c, then the nodes
    for (int lane = 0; lane < TokenLanes; lane++) begin
      step_ids[lane] = token_t'($urandom);
      results[lane]  = token_t'($urandom);
    end
    for (int node = 1; node <= count; node++) step_ids[pending_count+node] = node_token[node];
    for (int node = 0; node <= count; node++) results[pending_count+node] = target[node];
    pending = PendingW'(pending_count);

    // Shape as the walk takes it
    shape   = '0;
    for (int node = 1; node <= count; node++) begin
      shape.valid[node]  = 1'b1;
      shape.parent[node] = NodeW'(parent[node]);
      shape.depth[node]  = NodeW'(depth_of(node));
      shape.main[node]   = node <= main_chain_end();
      for (int other = 1; other <= Nodes; other++)
      shape.ancestors[node][other] = other <= count && is_ancestor(other, node);
    end
    for (int node = count + 1; node <= Nodes; node++) shape.parent[node] = NodeW'($urandom);

    if (expect_main < expect_path.size()) stat_off_chain++;
    if (expect_path.size() == main_chain_end() && main_chain_end() == count) stat_full++;
    if (pending_count != 0) stat_pending++;
    if (matching_children(0) >= 2) stat_root_matches[matching_children(0)]++;
    for (int step = 0; step + 1 < expect_path.size(); step++)
    if (matching_children(expect_path[step]) >= 2) stat_deep_matches++;
  endfunction

  function automatic void check_case();
    if (accepted != 4'(expect_path.size()))
      fail($sformatf("case %0d: %0d accepted, expected %0d", cases, accepted, expect_path.size()));
    if (main_count != 4'(expect_main))
      fail($sformatf("case %0d: %0d on the main chain, expected %0d", cases, main_count, expect_main
           ));
    for (int step = 0; step <= expect_path.size(); step++) begin
      token_t expected;
      expected = target[step==0?0 : expect_path[step-1]];
      if (path[step] != expected)
        fail($sformatf(
             "case %0d: path token %0d is %0d, expected %0d", cases, step, path[step], expected));
    end
  endfunction

  task automatic drive_noise();
    logic [$bits(walk_shape_t)-1:0] shape_bits;
    for (int index = 0; index < $bits(shape_bits); index++) shape_bits[index] = 1'($urandom);
    shape <= walk_shape_t'(shape_bits);
    for (int lane = 0; lane < TokenLanes; lane++) begin
      step_ids[lane] <= token_t'($urandom);
      results[lane]  <= token_t'($urandom);
    end
    pending <= PendingW'($urandom);
  endtask

  initial begin
    int runs;
    if (!$value$plusargs("cases=%d", runs)) runs = 4000;
    start = 1'b0;
    shape = '0;
    pending = '0;
    step_ids = '0;
    results = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (cases = 0; cases < runs; cases++) begin
      int latency;
      @(negedge clk);
      make_case(shape_kind_e'(cases % 6), tokens_kind_e'(cases / 6 % 3));
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;

      // Inputs count only in the start cycle, so they carry noise in every other cycle
      drive_noise();
      latency = 0;
      while (!done) begin
        @(posedge clk);
        if (++latency > 10) begin
          fail("no result within 10 cycles");
          break;
        end
      end
      check_case();
      @(posedge clk);
    end
    $display(
        "tb_fn_spec_walk: %0d cases, %0d with the path off the main chain, %0d full chains, %0d with pending tokens",
        runs, stat_off_chain, stat_full, stat_pending);
    $display("tb_fn_spec_walk: root with 2, 3, 4 matching children %0d, %0d, %0d, deeper %0d",
             stat_root_matches[2], stat_root_matches[3], stat_root_matches[4], stat_deep_matches);
    if (stat_off_chain == 0 || stat_full == 0 || stat_pending == 0)
      fail("coverage: no off-chain path, full chain or pending tokens");
    for (int matched = 2; matched <= 4; matched++)
    if (stat_root_matches[matched] == 0)
      fail($sformatf("coverage: no root with %0d matching children", matched));
    if (stat_deep_matches == 0) fail("coverage: no path through a node with matching siblings");
    if (errors == 0) $display("PASS tb_fn_spec_walk");
    else $display("FAIL tb_fn_spec_walk: %0d mismatches", errors);
    $finish;
  end

endmodule
