// Token-history client: reads and writes of up to eight consecutive ring entries.
// An access that runs past the end of the ring is split into two requests, the second one
// starting at entry 0, and the reply merges both parts back into lane order. One request is
// outstanding at a time, which is all the history traffic needs.

`include "fn_assert.svh"

module fn_spec_hist
  import fn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ext_addr_t       base_i,
    input logic      [4:0] size_log2_i,

    input  logic                                 op_valid_i,
    output logic                                 op_ready_o,
    input  logic                                 op_write_i,
    input  logic      [              31:0]       op_index_i,
    input  logic      [               3:0]       op_count_i,
    input  logic      [HistMaxEntries-1:0][31:0] op_data_i,
    output logic                                 done_valid_o,
    output logic                                 done_error_o,
    output logic                                 done_decerr_o,
    output ext_addr_t                            done_error_addr_o,
    output logic      [HistMaxEntries-1:0][31:0] done_data_o,

    output logic      hist_req_valid_o,
    input  logic      hist_req_ready_i,
    output hist_req_t hist_req_o,
    input  logic      hist_rsp_valid_i,
    input  hist_rsp_t hist_rsp_i
);

  localparam int unsigned EntryBytesLog2 = 2;

  typedef logic [HistMaxEntries-1:0][31:0] entries_t;

  typedef enum logic [1:0] {
    StateIdle,
    StateAddress,
    StateRequest,
    StateWait
  } state_e;

  state_e state_d, state_q;
  logic second_d, second_q;
  logic write_q;
  logic [31:0] offset_q;
  logic [3:0] count_q;
  logic [3:0] first_count_d, first_count_q;
  logic [3:0] second_count_d, second_count_q;
  entries_t data_q;
  entries_t merged_d, merged_q;
  logic error_d, error_q;
  logic decerr_d, decerr_q;
  ext_addr_t error_addr_d, error_addr_q;
  logic request_valid_d, request_valid_q;
  hist_req_t request_d, request_q;
  logic done_valid_d, done_valid_q;
  logic active_q;

  // Ring geometry. The split at the ring end is worked out in the address cycle, from the
  // registered offset, to keep the subtraction off the requesters' select.
  logic [31:0] ring_entries, ring_mask, room;
  logic wraps;

  assign ring_entries = 32'd1 << size_log2_i;
  assign ring_mask = ring_entries - 32'd1;
  assign room = ring_entries - offset_q;
  assign wraps = room < 32'(count_q);
  assign first_count_d = wraps ? room[3:0] : count_q;
  assign second_count_d = wraps ? count_q - room[3:0] : '0;

  assign op_ready_o = active_q && state_q == StateIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i && op_ready_o) begin
      write_q  <= op_write_i;
      offset_q <= op_index_i & ring_mask;
      count_q  <= op_count_i;
      data_q   <= op_data_i;
    end
    if (state_q == StateAddress) begin
      first_count_q  <= first_count_d;
      second_count_q <= second_count_d;
    end
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    second_d = second_q;
    merged_d = merged_q;
    error_d = error_q;
    decerr_d = decerr_q;
    error_addr_d = error_addr_q;
    request_valid_d = request_valid_q;
    request_d = request_q;
    done_valid_d = 1'b0;

    case (state_q)
      StateIdle: begin
        if (op_valid_i && op_ready_o) begin
          state_d  = StateAddress;
          second_d = 1'b0;
          error_d  = 1'b0;
        end
      end

      StateAddress: begin
        request_valid_d = 1'b1;
        request_d.write = write_q;
        request_d.addr = base_i + ext_addr_t'({offset_q, EntryBytesLog2'(0)});
        request_d.count = first_count_d;
        request_d.data = data_q;
        state_d = StateRequest;
      end

      StateRequest: begin
        if (hist_req_ready_i) begin
          request_valid_d = 1'b0;
          state_d = StateWait;
        end
      end

      StateWait: begin
        if (hist_rsp_valid_i) begin
          error_d = error_q || hist_rsp_i.error;
          if (hist_rsp_i.error && !error_q) begin
            decerr_d = hist_rsp_i.decerr;
            error_addr_d = hist_rsp_i.error_addr;
          end
          if (!second_q) begin
            merged_d = hist_rsp_i.data;
          end else begin
            for (int lane = 0; lane < HistMaxEntries; lane++) begin
              if (4'(lane) >= first_count_q) begin
                merged_d[lane] = hist_rsp_i.data[4'(lane)-first_count_q];
              end
            end
          end

          // Past the wrap the second part starts at entry 0, so at the base itself
          if (!second_q && second_count_q != '0 && !hist_rsp_i.error) begin
            second_d = 1'b1;
            request_valid_d = 1'b1;
            request_d.addr = base_i;
            request_d.count = second_count_q;
            for (int lane = 0; lane < HistMaxEntries; lane++) begin
              request_d.data[lane] = 4'(lane) + first_count_q < 4'(HistMaxEntries)
                  ? data_q[4'(lane)+first_count_q] : '0;
            end
            state_d = StateRequest;
          end else begin
            done_valid_d = 1'b1;
            state_d = StateIdle;
          end
        end
      end

      default: state_d = StateIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      second_q <= 1'b0;
      error_q <= 1'b0;
      request_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      second_q <= second_d;
      error_q <= error_d;
      request_valid_q <= request_valid_d;
      done_valid_q <= done_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    request_q <= request_d;
    merged_q <= merged_d;
    decerr_q <= decerr_d;
    error_addr_q <= error_addr_d;
  end

  assign hist_req_valid_o = request_valid_q;
  assign hist_req_o = request_q;
  assign done_valid_o = done_valid_q;
  assign done_error_o = error_q;
  assign done_decerr_o = decerr_q;
  assign done_error_addr_o = error_addr_q;
  assign done_data_o = merged_q;

  // Checks
  `FN_ASSERT_HANDSHAKE(hist_req_handshake_a, hist_req_valid_o, hist_req_ready_i, hist_req_o)
  `FN_ASSERT(op_count_range_a,
             op_valid_i |-> op_count_i >= 4'd1 && op_count_i <= 4'(HistMaxEntries))
  `FN_ASSERT(rsp_only_when_waiting_a, hist_rsp_valid_i |-> state_q == StateWait)
  `FN_ASSERT(rsp_kind_a, hist_rsp_valid_i |-> hist_rsp_i.write == write_q)
  `FN_ASSERT(request_in_ring_a, hist_req_valid_o |-> 32'(hist_req_o.count) <= ring_entries)
  `FN_ASSERT(valid_low_in_reset_a, !active_q |-> !hist_req_valid_o && !op_ready_o)

endmodule
