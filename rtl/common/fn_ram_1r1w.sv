// RAM with one read and one write port on one clock and a read latency of one cycle. Arrays of up
// to 4,096 bits are flops, and larger ones are tiled from the PDK's 128 x 64 register file macros
// with the read row registered for the output mux. A read of the address written in the same
// cycle returns the old word.

`include "fn_assert.svh"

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

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
  localparam bit USE_FLOPS = WIDTH * DEPTH <= FLOP_LIMIT_BITS;
  localparam bit DEPTH_POWER_OF_TWO = (DEPTH & (DEPTH - 1)) == 0;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH > MACRO_DEPTH) ? DEPTH / MACRO_DEPTH : 1;
  localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_enable_i) begin
        storage_q[write_address_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_data_q <= storage_q[read_address_i];
      end
    end

    assign read_data_o = read_data_q;

  end else if (DEPTH_POWER_OF_TWO) begin : g_macros

    logic [PADDED_WIDTH-1:0] write_data_padded;
    logic [PADDED_WIDTH-1:0] row_read_data[ROWS];
    logic [MACRO_ADDRESS_WIDTH-1:0] macro_read_address, macro_write_address;
    logic [ROW_WIDTH-1:0] read_row, write_row;
    logic [ROW_WIDTH-1:0] read_row_d, read_row_q;

    assign write_data_padded = PADDED_WIDTH'(write_data_i);

    // Address split
    if (ROWS > 1) begin : g_rows
      assign macro_read_address = read_address_i[MACRO_ADDRESS_WIDTH-1:0];
      assign macro_write_address = write_address_i[MACRO_ADDRESS_WIDTH-1:0];
      assign read_row = read_address_i[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign write_row = write_address_i[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
    end else begin : g_one_row
      assign macro_read_address = MACRO_ADDRESS_WIDTH'(read_address_i);
      assign macro_write_address = MACRO_ADDRESS_WIDTH'(write_address_i);
      assign read_row = '0;
      assign write_row = '0;
    end

    // Read row, kept until the next read
    assign read_row_d = read_enable_i ? read_row : read_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else begin
        read_row_q <= read_row_d;
      end
    end

    // Macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_read_enable, row_write_enable;
      assign row_read_enable  = read_enable_i && (ROWS == 1 || read_row == ROW_WIDTH'(row));
      assign row_write_enable = write_enable_i && (ROWS == 1 || write_row == ROW_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (row_read_enable),
            .raddr_in (macro_read_address),
            .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_write_enable),
            .waddr_in (macro_write_address),
            .wdata_in (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    // Padding columns beyond WIDTH are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_WIDTH-1:0] selected_row;
    /* verilator lint_on UNUSEDSIGNAL */
    assign selected_row = row_read_data[read_row_q];
    assign read_data_o  = selected_row[WIDTH-1:0];

  end else begin : g_unsupported
    $error(
        "fn_ram_1r1w: %0d x %0d bits needs macros, which take a power-of-two DEPTH", DEPTH, WIDTH
    );
  end

  // Checks
  if (!DEPTH_POWER_OF_TWO) begin : g_range_checks
    `FN_ASSERT(read_in_range_a, read_enable_i |-> read_address_i <= ADDRESS_WIDTH'(DEPTH - 1))
    `FN_ASSERT(write_in_range_a, write_enable_i |-> write_address_i <= ADDRESS_WIDTH'(DEPTH - 1))
  end
  `FN_ASSERT_KNOWN(enables_known_a, {read_enable_i, write_enable_i})
  `FN_ASSERT_KNOWN(write_address_known_a, write_enable_i ? write_address_i : '0)
  `FN_ASSERT_KNOWN(read_address_known_a, read_enable_i ? read_address_i : '0)
  `FN_COVER(read_during_write_c,
            read_enable_i && write_enable_i && read_address_i == write_address_i)

endmodule
