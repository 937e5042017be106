// Order-m stage of the rotation: y[r][i] = sum over a of Hm[r][a] x z[a][i] over one block. The
// FWHT output of a block is collected in a buffer of sixteen-row words, and a group of sixteen
// output rows accumulates one buffer word per run, m cycles in all, with 128 adders. Runs shorter
// than sixteen rows (k < 4) are packed sixteen rows to a group.

`include "fn_assert.svh"

module fn_rot_mix
  import fn_rot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic [2:0] k_i,
    input logic [5:0] m_i,
    input logic [OrderMax-1:0][OrderMax-1:0] hmat_i,
    input logic [BlockRowW-1:0] rows_i,

    input  logic       load_valid_i,
    input  fwht_step_t load_i,
    output logic       loaded_o,

    input  logic start_i,
    output logic reads_done_o,
    output logic idle_o,

    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output acc_step_t                 out_o,
    output logic      [BlockRowW-1:0] out_row_o
);

  localparam int unsigned GroupW = BlockWordW + 1;
  localparam int unsigned BeatW = $clog2(WordSteps);

  // Block buffer fill from the FWHT
  block_word_t staging_q, staging_next, buffer_read;
  logic [BlockRowW-1:0] load_step_q;
  logic load_word_end, load_block_end, buffer_write;
  logic write_q, write_last_q, loaded_q;
  logic [BlockWordW-1:0] write_address_q;

  assign load_block_end = load_valid_i && (BlockRowW'(load_step_q + 1'b1) << 1) >= rows_i;
  assign load_word_end  = load_valid_i && (load_step_q[BeatW-1:0] == BeatW'(WordSteps - 1));
  assign buffer_write   = load_word_end || load_block_end;

  always_comb begin
    staging_next = staging_q;
    for (int row = 0; row < StepRows; row++) begin
      staging_next[StepRows*load_step_q[BeatW-1:0]+row] = load_i[row];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_valid_i) begin
      staging_q <= staging_next;
    end
    write_address_q <= BlockWordW'(load_step_q >> 3);
  end

  // The buffer takes a word the cycle after its last rows, straight from the staging register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_last_q <= 1'b0;
    end else if (clear_i) begin
      write_q <= 1'b0;
      write_last_q <= 1'b0;
    end else begin
      write_q <= buffer_write;
      write_last_q <= load_block_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_step_q <= '0;
      loaded_q <= 1'b0;
    end else if (clear_i || start_i) begin
      load_step_q <= '0;
      loaded_q <= 1'b0;
    end else begin
      if (load_valid_i) begin
        load_step_q <= load_block_end ? '0 : load_step_q + 1'b1;
      end
      if (write_last_q) begin
        loaded_q <= 1'b1;
      end
    end
  end

  assign loaded_o = loaded_q;

  // Group walk: run r and chunk c for k >= 4, first run r0 of the group for k < 4
  logic wide;
  logic [2:0] chunk_log2, pack_log2;
  logic [5:0] pack_runs;
  logic running_q;
  logic [5:0] run_q, term_q;
  logic [GroupW-1:0] group_q, chunk_q;
  logic issue, issue_last_term, group_end, walk_end;
  logic out_full_q, last_in_flight;

  assign wide = k_i >= 3'd4;
  assign chunk_log2 = wide ? k_i - 3'd4 : 3'd0;
  assign pack_log2 = wide ? 3'd0 : 3'd4 - k_i;
  assign pack_runs = 6'd1 << pack_log2;

  assign issue_last_term = term_q == m_i - 6'd1;
  // A group's last term waits until the output buffer can take the sums
  assign issue = running_q && (!issue_last_term || (!out_full_q && !last_in_flight));
  assign group_end = issue && issue_last_term;
  assign walk_end = wide ?
      (run_q == m_i - 6'd1 && chunk_q == (GroupW'(1) << chunk_log2) - 1'b1) :
      (run_q + pack_runs >= m_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      run_q <= '0;
      term_q <= '0;
      group_q <= '0;
      chunk_q <= '0;
    end else if (clear_i) begin
      running_q <= 1'b0;
      run_q <= '0;
      term_q <= '0;
      group_q <= '0;
      chunk_q <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      run_q <= '0;
      term_q <= '0;
      group_q <= '0;
      chunk_q <= '0;
    end else if (issue) begin
      term_q <= issue_last_term ? '0 : term_q + 1'b1;
      if (group_end) begin
        group_q <= group_q + 1'b1;
        if (walk_end) begin
          running_q <= 1'b0;
        end else if (wide) begin
          if (chunk_q == (GroupW'(1) << chunk_log2) - 1'b1) begin
            chunk_q <= '0;
            run_q   <= run_q + 1'b1;
          end else begin
            chunk_q <= chunk_q + 1'b1;
          end
        end else begin
          run_q <= run_q + pack_runs;
        end
      end
    end
  end

  // Buffer address and signs of the term being read
  logic [BlockWordW-1:0] read_address;
  logic [3:0] read_offset;
  logic [WordRows-1:0] term_negate;
  logic [5:0] group_rows;

  always_comb begin
    if (wide) begin
      read_address = BlockWordW'((GroupW'(term_q) << chunk_log2) + chunk_q);
      read_offset  = '0;
    end else begin
      read_address = BlockWordW'(term_q >> pack_log2);
      read_offset  = 4'((term_q & (pack_runs - 1'b1)) << k_i);
    end
    for (int row = 0; row < WordRows; row++) begin
      logic [5:0] row_run;
      row_run = wide ? run_q : run_q + 6'(row >> k_i);
      term_negate[row] = row_run < 6'(OrderMax) && hmat_i[row_run[4:0]][term_q[4:0]];
    end
    if (wide || run_q + pack_runs <= m_i) begin
      group_rows = 6'(WordRows);
    end else begin
      group_rows = 6'((m_i - run_q) << k_i);
    end
  end

  // Term, read and select stages. The buffer addresses drive every macro column, so they come
  // straight from registers that load every cycle.
  logic term_valid_q, term_last_q;
  logic [BlockWordW-1:0] term_address_q;
  logic [3:0] term_offset_q;
  logic [WordRows-1:0] term_negate_q;
  logic [5:0] term_rows_q;
  logic [GroupW-1:0] term_group_q;

  fn_ram_1r1w #(
      .WIDTH($bits(block_word_t)),
      .DEPTH(BlockWords)
  ) u_buffer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_enable_i(write_q),
      .write_address_i(write_address_q),
      .write_data_i(staging_q),
      .read_enable_i(term_valid_q),
      .read_address_i(term_address_q),
      .read_data_o(buffer_read)
  );

  logic read_valid_q, read_last_q;
  logic [3:0] read_offset_q;
  logic [WordRows-1:0] read_negate_q;
  logic [5:0] read_rows_q;
  logic [GroupW-1:0] read_group_q;
  logic select_valid_q, select_last_q;
  logic [WordRows-1:0] select_negate_q;
  logic [5:0] select_rows_q;
  logic [GroupW-1:0] select_group_q;
  block_word_t select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q   <= 1'b0;
      read_valid_q   <= 1'b0;
      select_valid_q <= 1'b0;
    end else if (clear_i) begin
      term_valid_q   <= 1'b0;
      read_valid_q   <= 1'b0;
      select_valid_q <= 1'b0;
    end else begin
      term_valid_q   <= issue;
      read_valid_q   <= term_valid_q;
      select_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    term_address_q <= read_address;
    if (issue) begin
      term_last_q   <= issue_last_term;
      term_offset_q <= read_offset;
      term_negate_q <= term_negate;
      term_rows_q   <= group_rows;
      term_group_q  <= group_q;
    end
    if (term_valid_q) begin
      read_last_q   <= term_last_q;
      read_offset_q <= term_offset_q;
      read_negate_q <= term_negate_q;
      read_rows_q   <= term_rows_q;
      read_group_q  <= term_group_q;
    end
    if (read_valid_q) begin
      select_last_q   <= read_last_q;
      select_negate_q <= read_negate_q;
      select_rows_q   <= read_rows_q;
      select_group_q  <= read_group_q;
      for (int row = 0; row < WordRows; row++) begin
        logic [3:0] source;
        source = wide ? 4'(row) : read_offset_q + (4'(row) & ((4'd1 << k_i) - 4'd1));
        select_q[row] <= buffer_read[source];
      end
    end
  end

  assign last_in_flight = (term_valid_q && term_last_q) || (read_valid_q && read_last_q) ||
      (select_valid_q && select_last_q);

  // Accumulate
  localparam int unsigned LowW = AccW / 2;
  localparam int unsigned HighW = AccW - LowW;

  acc_value_t [WordRows-1:0][Tokens-1:0] acc_q, acc_next, out_q;
  logic [WordRows-1:0][Tokens-1:0] carry_q, carry_next, out_carry_q;
  logic [5:0] out_rows_q;
  logic [GroupW-1:0] out_group_q;
  logic [BeatW-1:0] out_beat_q;
  logic out_take, out_beat_last;

  // Each sum is kept as two halves, with the carry out of the lower half held in a register and
  // added into the upper half one term later, so no carry ripples through all 34 bits in a cycle.
  // A negative term is complemented and takes its sign as the carry in.
  always_comb begin
    for (int row = 0; row < WordRows; row++) begin
      for (int token = 0; token < Tokens; token++) begin
        acc_value_t term;
        logic [LowW:0] low;
        term = AccW'(select_q[row][token]) ^ {AccW{select_negate_q[row]}};
        low = (LowW + 1)'(acc_q[row][token][LowW-1:0]) + (LowW + 1)'(term[LowW-1:0]) +
            (LowW + 1)'(select_negate_q[row]);
        acc_next[row][token][LowW-1:0] = low[LowW-1:0];
        acc_next[row][token][AccW-1:LowW] = acc_q[row][token][AccW-1:LowW] +
            term[AccW-1:LowW] + HighW'(carry_q[row][token]);
        carry_next[row][token] = low[LowW];
      end
    end
  end

  // A group's last term leaves the sums zero for the next group
  always_ff @(posedge clk_i) begin
    if (clear_i || start_i || (select_valid_q && select_last_q)) begin
      acc_q   <= '0;
      carry_q <= '0;
    end else if (select_valid_q) begin
      acc_q   <= acc_next;
      carry_q <= carry_next;
    end
    if (select_valid_q && select_last_q) begin
      out_q <= acc_next;
      out_carry_q <= carry_next;
      out_rows_q <= select_rows_q;
      out_group_q <= select_group_q;
    end
  end

  // Output buffer, two rows a beat
  assign out_take = out_valid_o && out_ready_i;
  assign out_beat_last = (6'({out_beat_q, 1'b0}) + 6'd2) >= out_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_full_q <= 1'b0;
      out_beat_q <= '0;
    end else if (clear_i) begin
      out_full_q <= 1'b0;
      out_beat_q <= '0;
    end else begin
      if (select_valid_q && select_last_q) begin
        out_full_q <= 1'b1;
        out_beat_q <= '0;
      end else if (out_take) begin
        out_beat_q <= out_beat_q + 1'b1;
        if (out_beat_last) begin
          out_full_q <= 1'b0;
        end
      end
    end
  end

  // The last carry of each sum joins its upper half on the way out
  assign out_valid_o = out_full_q;
  always_comb begin
    for (int row = 0; row < StepRows; row++) begin
      for (int token = 0; token < Tokens; token++) begin
        acc_value_t value;
        value = out_q[StepRows*out_beat_q+row][token];
        out_o[row][token][LowW-1:0] = value[LowW-1:0];
        out_o[row][token][AccW-1:LowW] = value[AccW-1:LowW] +
            HighW'(out_carry_q[StepRows*out_beat_q+row][token]);
      end
    end
  end
  assign out_row_o = BlockRowW'({out_group_q, 4'd0}) + BlockRowW'({out_beat_q, 1'b0});

  assign reads_done_o = !running_q && !term_valid_q && !read_valid_q && !select_valid_q;
  assign idle_o = reads_done_o && !out_full_q;

  // Checks
  `FN_ASSERT(no_load_while_running_a, load_valid_i |-> !running_q)
  `FN_ASSERT(output_free_on_fill_a, select_valid_q && select_last_q |-> !out_full_q)
  `FN_ASSERT(order_in_range_a, running_q |-> m_i inside {[6'd1 : 6'd32]})
  // An abort clears a waiting output, so the handshake rules hold outside clears only
  `FN_ASSERT(out_hold_a, out_valid_o && !out_ready_i && !clear_i |=> out_valid_o)
  `FN_ASSERT(out_stable_a, out_valid_o && !out_ready_i && !clear_i |=> $stable({out_o, out_row_o}))

endmodule
