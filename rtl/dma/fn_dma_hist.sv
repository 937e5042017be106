// Token-history client: one access of up to eight entries at a time, as one or two single-beat
// bursts when the entries straddle a 32-byte word. A failed access reports the address of its
// failed burst, of the first part when both failed, and a failed read also its response.

`include "fn_assert.svh"

module fn_dma_hist
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  hist_req_t req_i,
    output logic      rsp_valid_o,
    output hist_rsp_t rsp_o,

    output logic      rd_valid_o,
    input  logic      rd_ready_i,
    output rd_burst_t rd_o,

    input logic  [NumReadPorts-1:0] beat_valid_i,
    input logic  [NumReadPorts-1:0] beat_part_i,
    input word_t [NumReadPorts-1:0] beat_data_i,
    input logic  [NumReadPorts-1:0] beat_error_i,
    input logic  [NumReadPorts-1:0] beat_decerr_i,

    output logic                           wr_valid_o,
    input  logic                           wr_ready_i,
    output wr_burst_t                      wr_o,
    output word_t     [1:0]                wdata_o,
    output logic      [1:0][WordBytes-1:0] wstrb_o,

    input logic b_valid_i,
    input logic b_error_i,
    input logic b_part_i
);

  typedef enum logic [1:0] {
    StateIdle,
    StateIssue,
    StateWait,
    StateRespond
  } state_e;

  state_e state_d, state_q;
  logic write_d, write_q;
  ext_addr_t word_addr_d, word_addr_q;
  logic [4:0] offset_d, offset_q;
  logic [3:0] count_d, count_q;
  logic two_d, two_q;
  logic part_d, part_q;
  logic [1:0] arrived_d, arrived_q;
  logic error_d, error_q;
  logic [1:0] part_error_d, part_error_q;
  logic [1:0] part_decerr_d, part_decerr_q;
  logic error_part;
  word_t [1:0] data_d, data_q;
  logic [1:0][WordBytes-1:0] strobe_d, strobe_q;
  logic [1:0] parts;
  logic issue;

  assign req_ready_o = state_q == StateIdle;
  assign parts = two_q ? 2'd2 : 2'd1;
  assign issue = state_q == StateIssue && (write_q ? wr_ready_i : rd_ready_i);

  // Burst of the current part
  always_comb begin
    rd_o = '0;
    rd_o.client = ClientHistory;
    rd_o.addr = word_addr_q + ext_addr_t'({part_q, 5'd0});
    rd_o.beats = BeatsW'(1);
    rd_o.hist_part = part_q;
    wr_o = '0;
    wr_o.client = ClientHistory;
    wr_o.addr = rd_o.addr;
    wr_o.beats = BeatsW'(1);
    wr_o.source = SourceHistory;
    wr_o.hist_part = part_q;
  end

  assign rd_valid_o = state_q == StateIssue && !write_q;
  assign wr_valid_o = state_q == StateIssue && write_q;
  assign wdata_o = data_q;
  assign wstrb_o = strobe_q;

  always_comb begin
    state_d = state_q;
    write_d = write_q;
    word_addr_d = word_addr_q;
    offset_d = offset_q;
    count_d = count_q;
    two_d = two_q;
    part_d = part_q;
    arrived_d = arrived_q;
    error_d = error_q;
    part_error_d = part_error_q;
    part_decerr_d = part_decerr_q;
    data_d = data_q;
    strobe_d = strobe_q;

    // Answers may come back before the second part has left
    if (state_q == StateIssue || state_q == StateWait) begin
      for (int port = 0; port < NumReadPorts; port++) begin
        if (!write_q && beat_valid_i[port]) begin
          data_d[beat_part_i[port]] = beat_data_i[port];
          error_d = error_d || beat_error_i[port];
          if (beat_error_i[port]) begin
            part_error_d[beat_part_i[port]]  = 1'b1;
            part_decerr_d[beat_part_i[port]] = beat_decerr_i[port];
          end
        end
      end
      if (write_q && b_valid_i) begin
        error_d = error_d || b_error_i;
        if (b_error_i) part_error_d[b_part_i] = 1'b1;
      end
      arrived_d = arrived_q + 2'(beat_valid_i[0] && !write_q) + 2'(beat_valid_i[1] && !write_q) +
          2'(b_valid_i && write_q);
    end

    case (state_q)
      StateIdle: begin
        if (req_valid_i) begin
          logic [2*WordW-1:0] shifted;
          logic [2*WordBytes-1:0] strobes;
          state_d = StateIssue;
          write_d = req_i.write;
          word_addr_d = {req_i.addr[ExtAddrW-1:5], 5'd0};
          offset_d = req_i.addr[4:0];
          count_d = req_i.count;
          two_d = 6'(req_i.addr[4:0]) + {req_i.count, 2'b00} > 6'd32;
          part_d = 1'b0;
          arrived_d = '0;
          error_d = 1'b0;
          part_error_d = '0;
          part_decerr_d = '0;
          shifted = (2 * WordW)'(req_i.data) << {req_i.addr[4:0], 3'd0};
          strobes = ((2 * WordBytes)'(1) << {req_i.count, 2'b00}) - 1'b1;
          strobes = strobes << req_i.addr[4:0];
          data_d = shifted;
          strobe_d = strobes;
        end
      end

      StateIssue: begin
        if (issue) begin
          part_d = 1'b1;
          if (part_q || !two_q) state_d = StateWait;
        end
      end

      StateWait: begin
        if (arrived_d == parts) state_d = StateRespond;
      end

      default: state_d = StateIdle;
    endcase
  end

  // Response
  assign error_part = !part_error_q[0];

  always_comb begin
    logic [2*WordW-1:0] joined;
    joined = {data_q[1], data_q[0]} >> {offset_q, 3'd0};
    rsp_o = '0;
    rsp_o.write = write_q;
    rsp_o.error = error_q;
    rsp_o.decerr = !write_q && part_decerr_q[error_part];
    rsp_o.error_addr = word_addr_q + ext_addr_t'({error_part, 5'd0});
    for (int entry = 0; entry < HistMaxEntries; entry++) begin
      if (!write_q && 4'(entry) < count_q) rsp_o.data[entry] = joined[32*entry+:32];
    end
  end

  assign rsp_valid_o = state_q == StateRespond;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q <= write_d;
    word_addr_q <= word_addr_d;
    offset_q <= offset_d;
    count_q <= count_d;
    two_q <= two_d;
    part_q <= part_d;
    arrived_q <= arrived_d;
    error_q <= error_d;
    part_error_q <= part_error_d;
    part_decerr_q <= part_decerr_d;
    data_q <= data_d;
    strobe_q <= strobe_d;
  end

  // Checks
  `FN_ASSERT(entries_aligned_a, req_valid_i && req_ready_o |-> req_i.addr[1:0] == '0)
  `FN_ASSERT(entry_count_a,
             req_valid_i && req_ready_o |-> req_i.count inside {[1 : HistMaxEntries]})
  `FN_ASSERT(beats_only_when_busy_a,
             beat_valid_i != '0 |-> state_q inside {StateIssue, StateWait} && !write_q)
  `FN_ASSERT(error_part_a, rsp_valid_o && error_q |-> part_error_q != '0)
  `FN_ASSERT(b_only_when_busy_a, b_valid_i |-> state_q inside {StateIssue, StateWait} && write_q)

endmodule
