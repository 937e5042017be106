// Valid/ready register slice that cuts both the data and the ready path.
// A main register drives the output and a skid register catches the one beat that arrives
// after the downstream stall, so in_ready_o comes straight from a flop and a beat can pass
// every cycle.

`include "fn_assert.svh"

module fn_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic main_valid_d, main_valid_q;
  logic skid_valid_d, skid_valid_q;
  logic [WIDTH-1:0] main_data_d, main_data_q;
  logic [WIDTH-1:0] skid_data_d, skid_data_q;
  logic push, main_free;

  assign in_ready_o = !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_data_q;

  assign push = in_valid_i && in_ready_o;
  assign main_free = !main_valid_q || out_ready_i;

  // Main and skid registers
  always_comb begin
    main_valid_d = main_valid_q;
    main_data_d  = main_data_q;
    skid_valid_d = skid_valid_q;
    skid_data_d  = skid_data_q;
    if (main_free) begin
      if (skid_valid_q) begin
        main_valid_d = 1'b1;
        main_data_d  = skid_data_q;
        skid_valid_d = 1'b0;
      end else begin
        main_valid_d = push;
        main_data_d  = in_data_i;
      end
    end else if (push) begin
      skid_valid_d = 1'b1;
      skid_data_d  = in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    main_data_q <= main_data_d;
    skid_data_q <= skid_data_d;
  end

  // Checks
  `FN_ASSERT(skid_implies_main_a, skid_valid_q |-> main_valid_q)
  `FN_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `FN_ASSERT_KNOWN(out_ready_known_a, out_ready_i)
  `FN_ASSERT_HANDSHAKE(in_handshake_a, in_valid_i, in_ready_o, in_data_i)
  `FN_ASSERT_HANDSHAKE(out_handshake_a, out_valid_o, out_ready_i, out_data_o)
  `FN_COVER(skid_used_c, skid_valid_q && out_ready_i)

endmodule
