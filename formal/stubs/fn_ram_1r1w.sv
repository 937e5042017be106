// Proof stand-in for fn_ram_1r1w, with free read data

module fn_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     write_enable_i,
    input  logic [ADDRESS_WIDTH-1:0] write_address_i,
    input  logic [        WIDTH-1:0] write_data_i,
    input  logic                     read_enable_i,
    input  logic [ADDRESS_WIDTH-1:0] read_address_i,
    output logic [        WIDTH-1:0] read_data_o
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign read_data_o = free_data;

endmodule
