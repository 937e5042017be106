// Register port testbench of TREE_SHAPE

`timescale 1ns / 1ps

module tb_fn_regs_tree;
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_axi_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned Rounds = 400;
  localparam logic [31:0] FieldMask = 32'h7777_7777;

  `include "regs_tb_dut.svh"

  logic [31:0] model_shape;
  int unsigned accepted = 0;
  int unsigned refused = 0;

  // Legality as the interface specification words it: n from 1 to 7, every node up to n after
  // its parent, and at most four children per node among nodes 1 to n
  function automatic bit shape_ok(logic [31:0] word);
    int unsigned nodes = word[2:0];
    int unsigned children[8] = '{default: 0};
    if (nodes == 0) return 0;
    for (int unsigned node = 1; node <= nodes; node++) begin
      int unsigned parent = word[4*node+:3];
      if (parent >= node) return 0;
      children[parent]++;
    end
    foreach (children[parent]) if (children[parent] > 4) return 0;
    return 1;
  endfunction

  // Mostly trees, some with a crowded node, some with a late parent, some noise
  function automatic logic [31:0] random_shape();
    logic [31:0] word = $urandom;
    int unsigned nodes = $urandom_range(7, 1);
    int unsigned crowded = $urandom_range(2, 0);
    word[2:0] = 3'(nodes);
    case ($urandom_range(
        9, 0
    ))
      0, 1, 2, 3: begin
        for (int unsigned node = 1; node <= 7; node++)
        word[4*node+:3] = 3'($urandom_range(node - 1, 0));
      end
      4, 5: begin
        for (int unsigned node = 1; node <= 7; node++) begin
          word[4*node+:3] = node > crowded ? 3'(crowded) : 3'($urandom_range(node - 1, 0));
        end
      end
      6: begin
        for (int unsigned node = 1; node <= 7; node++)
        word[4*node+:3] = 3'($urandom_range(node - 1, 0));
        word[4*nodes+:3] = 3'($urandom_range(7, nodes));
      end
      7: word[2:0] = 3'd0;
      default: ;
    endcase
    return word;
  endfunction

  task automatic check_shape(input string when);
    read_check(RegTreeShape, model_shape & FieldMask);
    check({"run_cfg_o nodes ", when}, 64'(run_cfg.tree_shape.nodes), 64'(model_shape[2:0]));
    for (int unsigned node = 1; node <= MaxTreeNodes; node++) begin
      check($sformatf("run_cfg_o parent of node %0d %s", node, when),
            64'(run_cfg.tree_shape.parent[node]), 64'(model_shape[4*node+:3]));
    end
  endtask

  task automatic shape_write(input logic [31:0] word, input bit ok, input string what,
                             input logic [3:0] strobe = 4'hF);
    write(RegTreeShape, word, ok ? RespOkay : RespSlverr, strobe);
    if (ok) begin
      model_shape = word;
      accepted++;
    end else begin
      refused++;
    end
    check_shape(what);
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $fatal(1, "FAIL tb_fn_regs_tree: watchdog");
  end

  initial begin
    req = '0;
    layer_marker = '0;
    step_start = '0;
    bank_switch = '0;
    ctx_idle = '1;
    run_active = 1'b0;
    run_done = 1'b0;
    ctx_status = '0;
    token_commit = 1'b0;
    parked = '0;
    fault_valid = 1'b0;
    fault = '0;
    perf = '0;
    prog_load_ready = '0;
    prog_load_done = '0;
    prog_load_error = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // Reset value: one node, every parent 0
    model_shape = 32'h0000_0001;
    check_shape("after reset");

    // Legal shapes: a chain, a full fan-out and written bits outside the fields
    shape_write(32'h6543_2107, 1, "chain of seven");
    shape_write(32'h1110_0007, 1, "four children of the root, three of node 1");
    shape_write(32'h8888_8889, 1, "bits outside the fields");
    shape_write(32'h0000_0004, 1, "four children of the root");

    // Five children, among nodes 1 to n only
    shape_write(32'h0000_0005, 0, "five children of the root");
    shape_write(32'h0111_1107, 0, "five children of node 1");
    shape_write(32'h2222_2007, 0, "five children of node 2");
    shape_write(32'h0000_0003, 1, "three of seven root children in use");

    // A parent at or after its node
    shape_write(32'h0000_0011, 0, "node 1 its own parent");
    shape_write(32'h0000_3003, 0, "node 3 its own parent");
    shape_write(32'h0000_0502, 0, "node 2 under node 5");
    shape_write(32'h7654_3217, 0, "every node its own parent");

    // No nodes
    shape_write(32'h0000_0000, 0, "n = 0");
    shape_write(32'h6543_2100, 0, "n = 0 with a chain");

    // Nodes above n are stored as written
    shape_write(32'h7675_7102, 1, "n = 2, nodes 3 to 7 out of order");
    shape_write(32'h7777_7701, 1, "n = 1, nodes 2 to 7 under node 7");

    // Partial strobes are refused and keep the shape
    shape_write(32'h6543_2107, 0, "strobe 0111", 4'b0111);
    shape_write(32'h6543_2107, 0, "strobe 0001", 4'b0001);
    shape_write(32'h6543_2107, 0, "strobe 0000", 4'b0000);

    // Writable while a run is active
    @(negedge clk_i);
    run_active = 1'b1;
    shape_write(32'h3210_0007, 1, "while running");
    shape_write(32'h0000_0000, 0, "n = 0 while running");
    @(negedge clk_i);
    run_active = 1'b0;

    // Random words against the model, stopped and running by turns
    for (int round = 0; round < Rounds; round++) begin
      logic [31:0] word;
      logic [ 3:0] strobe;
      word   = random_shape();
      strobe = $urandom_range(15, 0) == 0 ? 4'($urandom_range(14, 0)) : 4'hF;
      if (round % 20 == 0) begin
        @(negedge clk_i);
        run_active = $urandom_range(1, 0);
      end
      shape_write(word, strobe == 4'hF && shape_ok(word), $sformatf("random %08h", word), strobe);
    end
    @(negedge clk_i);
    run_active = 1'b0;

    // Other registers keep working beside it
    read_check(RegRunCfg, 32'h10);
    read_check(RegSampleInvTemp, SampleInvTempReset);

    $display("tb_fn_regs_tree: %0d checks, %0d writes accepted, %0d refused", checks, accepted,
             refused);
    if (accepted < Rounds / 4 || refused < Rounds / 10) begin
      errors++;
      $error("too few accepted or refused writes");
    end
    if (errors == 0) $display("PASS tb_fn_regs_tree");
    else $display("FAIL tb_fn_regs_tree: %0d errors", errors);
    $finish;
  end

endmodule
