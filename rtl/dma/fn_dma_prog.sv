// Program fetch: cuts a program read into bursts tagged with the word index of their first beat

`include "fn_assert.svh"

module fn_dma_prog
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  prog_rd_req_t req_i,

    output logic      out_valid_o,
    input  logic      out_ready_i,
    output rd_burst_t out_o
);

  logic active_d, active_q;
  ctx_t ctx_d, ctx_q;
  ext_addr_t addr_d, addr_q;
  logic [ProgAddrW-1:0] remain_d, remain_q;
  logic [ProgAddrW-2:0] index_d, index_q;
  logic out_valid_d, out_valid_q;
  rd_burst_t out_d, out_q;
  logic [BeatsW-1:0] length;
  logic [PageWordW:0] to_page;
  logic emit;

  assign req_ready_o = !active_q;
  assign to_page = (PageWordW + 1)'(PageWords) - {1'b0, addr_q[PageWordW+4:5]};

  always_comb begin
    length = BeatsW'(LpBurstBeats);
    if (remain_q < ProgAddrW'(length)) length = BeatsW'(remain_q);
    if (to_page < (PageWordW + 1)'(length)) length = BeatsW'(to_page);
  end

  assign emit = active_q && (!out_valid_q || out_ready_i);

  always_comb begin
    active_d = active_q;
    ctx_d = ctx_q;
    addr_d = addr_q;
    remain_d = remain_q;
    index_d = index_q;
    out_valid_d = out_valid_q && !out_ready_i;
    out_d = out_q;

    if (req_valid_i && req_ready_o) begin
      active_d = req_i.words != '0;
      ctx_d = req_i.ctx;
      addr_d = req_i.addr;
      remain_d = req_i.words;
      index_d = '0;
    end

    if (emit) begin
      out_valid_d = 1'b1;
      out_d = '0;
      out_d.client = ClientProgram;
      out_d.ctx = ctx_q;
      out_d.addr = addr_q;
      out_d.beats = length;
      out_d.index = index_q;
      addr_d = addr_q + ext_addr_t'({length, 5'd0});
      remain_d = remain_q - ProgAddrW'(length);
      index_d = index_q + (ProgAddrW - 1)'(length);
      if (remain_q == ProgAddrW'(length)) active_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      active_q <= active_d;
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_q <= ctx_d;
    addr_q <= addr_d;
    remain_q <= remain_d;
    index_q <= index_d;
    out_q <= out_d;
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // Checks
  `FN_ASSERT(program_aligned_a, req_valid_i && req_ready_o |-> req_i.addr[4:0] == '0)
  `FN_ASSERT(program_fits_a, req_valid_i && req_ready_o |-> req_i.words <= ProgAddrW'(ProgWords))
  `FN_ASSERT_HANDSHAKE(out_handshake_a, out_valid_o, out_ready_i, out_o)

endmodule
