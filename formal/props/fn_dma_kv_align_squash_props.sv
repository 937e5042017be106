// Old-epoch K rows of the realigner: a row whose context was aborted while the row was held is
// read out with the write cleared, so its staged words reach no KVB word, and a row that was never
// aborted is written.

`include "fn_assert.svh"

module fn_dma_kv_align_squash_props
  import fn_pkg::*;
  import fn_dma_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 row_free_o,
    input logic    [KvRowW-1:0] row_id_o,
    input logic                 alloc_i,
    input kv_row_t              alloc_row_i,
    input logic    [NumCtx-1:0] abort_i,
    input logic                 read_enable,
    input logic                 last_read,
    input logic    [KvRowW-1:0] read_row_q,
    input logic    [KvRows-1:0] used_q,
    input kv_row_t [KvRows-1:0] row_q,
    input logic                 meta_valid_q,
    input logic                 combine_valid_q,
    input logic                 out_valid_o,
    input logic                 busy_o,
    input logic                 meta_write
);

  // Rows from their allocation to the read of their last word, and whether their context was
  // aborted since
  logic [KvRows-1:0] held_q, aborted_q;
  logic read_aborted, read_clean;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      aborted_q <= '0;
    end else begin
      for (int row = 0; row < KvRows; row++) begin
        if (held_q[row] && abort_i[row_q[row].ctx]) aborted_q[row] <= 1'b1;
      end
      if (read_enable && last_read) held_q[read_row_q] <= 1'b0;
      if (alloc_i) begin
        held_q[row_id_o] <= 1'b1;
        aborted_q[row_id_o] <= 1'b0;
      end
    end
  end

  assign read_aborted = read_enable && aborted_q[read_row_q];
  assign read_clean   = read_enable && !aborted_q[read_row_q];

  // The write flag of a read is taken from the row one cycle later, so it is checked there
  logic read_aborted_q, read_clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_aborted_q <= 1'b0;
      read_clean_q   <= 1'b0;
    end else begin
      read_aborted_q <= read_aborted;
      read_clean_q   <= read_clean;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The read side allocates only free rows
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) assume (!alloc_i || row_free_o);
  end

  // Proof form
  always_comb begin
    if (rst_ni) begin
      aborted_row_not_written_i : assert (!(read_aborted_q && meta_write));
      clean_row_written_i : assert (!(read_clean_q && !meta_write));
      held_row_busy_i : assert (held_q == '0 || busy_o);
    end
  end
`else
  // Simulation form
  `FN_ASSERT(aborted_row_not_written_a, read_aborted |=> !meta_write)
  `FN_ASSERT(clean_row_written_a, read_clean |=> meta_write)
  `FN_ASSERT(held_row_busy_a, held_q != '0 |-> busy_o)
`endif

endmodule

bind fn_dma_kv_align fn_dma_kv_align_squash_props u_fn_dma_kv_align_squash_props (
    .*,
    .meta_write(meta_q.write)
);
