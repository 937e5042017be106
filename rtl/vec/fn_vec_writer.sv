// Write side of the vector unit: a RAM queue of output entries and the two write lanes.
// Every entry holds up to two words with their addresses. The producer reserves room before
// a group enters the lanes, because the lane pipelines cannot stall, and free_o counts only
// the RAM. Four staging entries cover the read latency of the RAM. The writer is empty only
// once the scratchpad has reported every word it took as written.

`include "fn_assert.svh"

module fn_vec_writer
  import fn_pkg::*;
  import fn_vec_pkg::*;
#(
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    input  logic      [WriteLanes-1:0] in_words_i,
    input  tb_addr_t  [WriteLanes-1:0] in_addr_i,
    input  word_t     [WriteLanes-1:0] in_data_i,
    output logic      [    CountW-1:0] free_o,
    output logic                       empty_o,
    output logic      [WriteLanes-1:0] spad_valid_o,
    input  logic      [WriteLanes-1:0] spad_ready_i,
    output spad_req_t [WriteLanes-1:0] spad_req_o,
    input  logic      [WriteLanes-1:0] spad_done_i
);

  localparam int unsigned AddressW = $clog2(DEPTH);
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);

  typedef struct packed {
    logic [WriteLanes-1:0] words;
    tb_addr_t [WriteLanes-1:0] addr;
    word_t [WriteLanes-1:0] data;
  } entry_t;

  logic [AddressW-1:0] write_pointer_q, read_pointer_q;
  logic [CountW-1:0] count_q;
  logic reading_q;
  logic read_issue;
  entry_t entry_in, entry_ram, entry_staged;
  logic staged_valid, staged_ready, staged_pop;
  logic [StageCountW-1:0] staged_count;

  assign entry_in = '{words: in_words_i, addr: in_addr_i, data: in_data_i};

  fn_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_enable_i(in_valid_i),
      .write_address_i(write_pointer_q),
      .write_data_i(entry_in),
      .read_enable_i(read_issue),
      .read_address_i(read_pointer_q),
      .read_data_o(entry_ram)
  );

  // Reads run ahead only as far as the staging FIFO has room
  assign read_issue = !flush_i && count_q != '0 &&
      (StageCountW'(staged_count) + StageCountW'(reading_q) < StageCountW'(StageDepth - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
      reading_q <= 1'b0;
    end else if (flush_i) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
      reading_q <= 1'b0;
    end else begin
      write_pointer_q <= write_pointer_q + AddressW'(in_valid_i);
      read_pointer_q <= read_pointer_q + AddressW'(read_issue);
      count_q <= count_q + CountW'(in_valid_i) - CountW'(read_issue);
      reading_q <= read_issue;
    end
  end

  fn_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(StageDepth)
  ) u_staged (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(reading_q && !flush_i),
      .in_ready_o(staged_ready),
      .in_data_i(entry_ram),
      .out_valid_o(staged_valid),
      .out_ready_i(staged_pop),
      .out_data_o(entry_staged),
      .count_o(staged_count)
  );

  // Write lanes: an entry moves on when both lane registers can take it
  logic [WriteLanes-1:0] lane_valid_q, lane_free, lane_written;
  tb_addr_t [WriteLanes-1:0] lane_addr_q;
  word_t [WriteLanes-1:0] lane_data_q;

  assign lane_free  = ~lane_valid_q | spad_ready_i;
  assign staged_pop = staged_valid && (lane_free == '1);

  for (genvar lane = 0; lane < WriteLanes; lane++) begin : g_lane
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_valid_q[lane] <= 1'b0;
      end else if (staged_pop) begin
        lane_valid_q[lane] <= entry_staged.words[lane];
      end else if (spad_ready_i[lane]) begin
        lane_valid_q[lane] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (staged_pop) begin
        lane_addr_q[lane] <= entry_staged.addr[lane];
        lane_data_q[lane] <= entry_staged.data[lane];
      end
    end

    // Words taken by the scratchpad and not yet written, at most three
    logic [1:0] unwritten_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unwritten_q <= '0;
      end else begin
        unwritten_q <= unwritten_q + 2'(lane_valid_q[lane] && spad_ready_i[lane]) -
            2'(spad_done_i[lane]);
      end
    end

    assign lane_written[lane] = unwritten_q == '0;

    assign spad_valid_o[lane] = lane_valid_q[lane];
    assign spad_req_o[lane].write = 1'b1;
    assign spad_req_o[lane].addr = SpadTbBase | spad_addr_t'(lane_addr_q[lane]);
    assign spad_req_o[lane].wdata = lane_data_q[lane];

    `FN_ASSERT_HANDSHAKE(write_hs_a, spad_valid_o[lane], spad_ready_i[lane], spad_req_o[lane])
    `FN_ASSERT(done_expected_a, spad_done_i[lane] |-> unwritten_q != '0)
    `FN_ASSERT(unwritten_bound_a,
               unwritten_q != 2'd3 || !(lane_valid_q[lane] && spad_ready_i[lane]))
  end

  assign free_o = CountW'(DEPTH) - count_q;
  assign empty_o = count_q == '0 && !reading_q && !staged_valid && lane_valid_q == '0 &&
      lane_written == '1;

  `FN_ASSERT(no_overflow_a, in_valid_i |-> count_q < CountW'(DEPTH))
  `FN_ASSERT(staged_room_a, reading_q && !flush_i |-> staged_ready)

endmodule
