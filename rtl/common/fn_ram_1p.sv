// Single-port RAM with a read latency of one cycle and whole-word writes. Arrays of up to 4,096
// bits are flops, and larger ones are tiled from the PDK's one-port macros in columns of 256 bits
// and rows of 64 or 256 words, with the read row registered for the output mux. read_data_o holds
// the last word read until the next read.

`include "fn_assert.svh"

module fn_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     request_i,
    input  logic                     write_i,
    input  logic [ADDRESS_WIDTH-1:0] address_i,
    input  logic [        WIDTH-1:0] write_data_i,
    output logic [        WIDTH-1:0] read_data_o
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam bit USE_FLOPS = WIDTH * DEPTH <= FLOP_LIMIT_BITS;
  localparam bit DEPTH_POWER_OF_TWO = (DEPTH & (DEPTH - 1)) == 0;

  // The 64-word macro is used when the whole depth fits in it
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH > MACRO_DEPTH) ? DEPTH / MACRO_DEPTH : 1;
  localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (request_i && write_i) begin
        storage_q[address_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (request_i && !write_i) begin
        read_data_q <= storage_q[address_i];
      end
    end

    assign read_data_o = read_data_q;

  end else if (DEPTH_POWER_OF_TWO) begin : g_macros

    logic [PADDED_WIDTH-1:0] write_data_padded;
    logic [PADDED_WIDTH-1:0] row_read_data[ROWS];
    logic [MACRO_ADDRESS_WIDTH-1:0] macro_address;
    logic [ROW_WIDTH-1:0] row_address;
    logic [ROW_WIDTH-1:0] read_row_d, read_row_q;

    assign write_data_padded = PADDED_WIDTH'(write_data_i);

    // Address split
    if (ROWS > 1) begin : g_rows
      assign macro_address = address_i[MACRO_ADDRESS_WIDTH-1:0];
      assign row_address   = address_i[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
    end else begin : g_one_row
      assign macro_address = MACRO_ADDRESS_WIDTH'(address_i);
      assign row_address   = '0;
    end

    // Read row, kept until the next read
    assign read_row_d = (request_i && !write_i) ? row_address : read_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else begin
        read_row_q <= read_row_d;
      end
    end

    // Macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;
      assign row_enable = request_i && (ROWS == 1 || row_address == ROW_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (write_i),
              .addr_in(macro_address),
              .wd_in  (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (write_i),
              .addr_in(macro_address),
              .wd_in  (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Padding columns beyond WIDTH are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_WIDTH-1:0] selected_row;
    /* verilator lint_on UNUSEDSIGNAL */
    assign selected_row = row_read_data[read_row_q];
    assign read_data_o  = selected_row[WIDTH-1:0];

  end else begin : g_unsupported
    $error("fn_ram_1p: %0d x %0d bits needs macros, which take a power-of-two DEPTH", DEPTH, WIDTH);
  end

  // Checks
  if (!DEPTH_POWER_OF_TWO) begin : g_range_checks
    `FN_ASSERT(address_in_range_a, request_i |-> address_i <= ADDRESS_WIDTH'(DEPTH - 1))
  end
  `FN_ASSERT_KNOWN(request_known_a, request_i)
  `FN_ASSERT_KNOWN(control_known_a, request_i ? {write_i, address_i} : '0)

endmodule
