// Burst generator of one context's DWL command. NMSCOPY is one run of beats, and DLOAD walks its
// matrix row by row, a row being one block of input channels of one tile, with the row's codebooks
// ahead of its index beats, so each codebook is fetched once and before the indices that use it.
// Each burst is planned in one cycle and offered in the next.

`include "fn_assert.svh"

module fn_vqdec_gen
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_vqdec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input cmd_t cmd_i,
    input logic abort_i,

    output logic   burst_valid_o,
    input  logic   burst_take_i,
    output burst_t burst_o,
    output logic   done_o
);

  typedef enum logic [3:0] {
    StateIdle,
    StateSetup,
    StateBookStart,
    StateCopyPlan,
    StateRowLimit,
    StateRowHalf,
    StateRowLeft,
    StateRowBeats,
    StateBookPlan,
    StateIndexPlan,
    StateOffer,
    StateRowNext,
    StateDone
  } state_e;

  localparam int unsigned HalfW = 30;
  localparam int unsigned RowSumW = SizeW + 2;

  state_e state_q, state_d;
  draft_load_ops_t draft_ops;
  nms_copy_ops_t copy_ops;
  logic is_draft_q;

  // Command fields
  addr_t index_addr_q, book_addr_q, copy_addr_q;
  logic [23:0] book_offset_q;
  logic [SizeW-1:0] k_size_q, n_size_q;
  logic [RowSumW-1:0] span_q;
  logic [8:0] row_books_q;
  logic [10:0] tile_last_q;

  // Copy walk
  logic [16:0] copy_left_q;
  logic copy_odd_q;
  tb_addr_t tb_q;

  // Matrix walk
  logic [10:0] tile_q;
  logic [SizeW-1:0] k_start_q;
  logic [HalfW-1:0] tile_half_q, row_half_q, index_beat_q;
  logic [SizeW-1:0] row_end_q;
  logic last_in_tile_q, last_row_q;
  logic [HalfW-1:0] index_left_q;
  logic [8:0] book_left_q;

  // Offered burst
  burst_t burst_q;
  logic [RowSumW-1:0] row_sum;
  logic [HalfW-1:0] row_end_beat;

  // Pointer sums, formed from flops alone so that the state only selects them
  addr_t book_start_q, book_next, index_next, copy_next;
  tb_addr_t tb_next;
  logic [HalfW-1:0] row_left_q, tile_next_q, index_left_next;

  assign book_next = book_addr_q + (addr_t'(burst_q.beats) << BeatBytesLog2);
  assign index_next = index_addr_q + (addr_t'(burst_q.beats) << BeatBytesLog2);
  assign copy_next = copy_addr_q + (addr_t'(burst_q.beats) << BeatBytesLog2);
  assign tb_next = tb_q + (tb_addr_t'(burst_q.beats) << 1);
  assign index_left_next = index_left_q - HalfW'(burst_q.beats);

  assign draft_ops = draft_load_ops_t'(cmd_i.operands);
  assign copy_ops = nms_copy_ops_t'(cmd_i.operands);
  assign row_sum = RowSumW'(k_start_q) + span_q;
  assign row_end_beat = row_half_q >> 1;

  function automatic logic [2:0] lanes_log2(logic [5:0] lanes);
    case (lanes)
      6'd2: return 3'd1;
      6'd4: return 3'd2;
      6'd8: return 3'd3;
      6'd16: return 3'd4;
      6'd32: return 3'd5;
      default: return 3'd0;
    endcase
  endfunction

  // Beats of a burst: at most 16, up to the 4 KB page and up to what is left
  function automatic logic [BeatCountW-1:0] burst_beats(logic [5:0] page_beat,
                                                        logic [HalfW-1:0] left);
    logic [6:0] to_page;
    logic [BeatCountW-1:0] beats;
    to_page = 7'd64 - 7'(page_beat);
    beats   = BeatCountW'(NmBurstBeats);
    if (to_page < 7'(beats)) beats = BeatCountW'(to_page);
    if (left < HalfW'(beats)) beats = BeatCountW'(left);
    return beats;
  endfunction

  // Walk
  always_comb begin
    state_d = state_q;
    case (state_q)
      StateSetup: state_d = is_draft_q ? StateBookStart : StateCopyPlan;
      StateBookStart: state_d = StateRowLimit;
      StateCopyPlan: state_d = copy_left_q == '0 ? StateDone : StateOffer;
      StateRowLimit: state_d = StateRowHalf;
      StateRowHalf: state_d = StateRowLeft;
      StateRowLeft: state_d = StateRowBeats;
      StateRowBeats: state_d = StateBookPlan;
      StateBookPlan: state_d = StateOffer;
      StateIndexPlan: state_d = index_left_q == '0 ? StateRowNext : StateOffer;
      StateOffer: begin
        if (burst_take_i) begin
          case (burst_q.kind)
            KindCopy: state_d = StateCopyPlan;
            KindBook: state_d = book_left_q == 9'(burst_q.beats) ? StateIndexPlan : StateBookPlan;
            default:  state_d = StateIndexPlan;
          endcase
        end
      end
      StateRowNext: state_d = last_row_q ? StateDone : StateRowLimit;
      default: ;
    endcase
    if (start_i) begin
      state_d = StateSetup;
    end
    if (abort_i) begin
      state_d = StateIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // Command capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_draft_q <= 1'b0;
      index_addr_q <= '0;
      book_offset_q <= '0;
      copy_addr_q <= '0;
      k_size_q <= '0;
      n_size_q <= '0;
      span_q <= '0;
      row_books_q <= '0;
      copy_left_q <= '0;
      copy_odd_q <= 1'b0;
      tb_q <= '0;
    end else if (start_i) begin
      is_draft_q <= cmd_i.opcode == OpDraftLoad;
      index_addr_q <= cmd_i.ext_addr;
      book_offset_q <= draft_ops.codebook_offset;
      copy_addr_q <= cmd_i.ext_addr;
      k_size_q <= cmd_i.size_a;
      n_size_q <= cmd_i.size_b;
      span_q <= draft_ops.block_span_log2 >= 5'(SizeW) ? RowSumW'(1) << SizeW :
          RowSumW'(1) << draft_ops.block_span_log2;
      row_books_q <= 9'd256 >> lanes_log2(draft_ops.block_lanes);
      copy_left_q <= (17'(copy_ops.words) + 17'd1) >> 1;
      copy_odd_q <= copy_ops.words[0];
      tb_q <= copy_ops.tb_addr;
    end else if (state_q == StateOffer && burst_take_i) begin
      case (burst_q.kind)
        KindCopy: begin
          copy_addr_q <= copy_next;
          copy_left_q <= copy_left_q - 17'(burst_q.beats);
          tb_q <= tb_next;
        end
        KindIndex: index_addr_q <= index_next;
        default:   ;
      endcase
    end
  end

  // Wide sums of the walk, each in an adder of its own and registered a cycle ahead of its use.
  // The row's sums settle in the cycles RowHalf and RowLeft, and the tile sum while the row runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      book_start_q <= '0;
      row_left_q   <= '0;
      row_half_q   <= '0;
      tile_next_q  <= '0;
    end else begin
      book_start_q <= index_addr_q + addr_t'(book_offset_q);
      row_left_q   <= row_end_beat - index_beat_q;
      // Indices up to the row end, plus one so that the halving rounds up to whole beats
      row_half_q   <= tile_half_q + HalfW'(row_end_q) + HalfW'(1);
      tile_next_q  <= tile_half_q + HalfW'(k_size_q);
    end
  end

  // Matrix walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      book_addr_q <= '0;
      tile_last_q <= '0;
      tile_q <= '0;
      k_start_q <= '0;
      tile_half_q <= '0;
      index_beat_q <= '0;
      row_end_q <= '0;
      last_in_tile_q <= 1'b0;
      last_row_q <= 1'b0;
      index_left_q <= '0;
      book_left_q <= '0;
    end else begin
      case (state_q)
        StateBookStart: book_addr_q <= book_start_q;
        StateSetup: begin
          tile_last_q <= 11'((n_size_q - SizeW'(1)) >> 7);
          tile_q <= '0;
          k_start_q <= '0;
          tile_half_q <= '0;
          index_beat_q <= '0;
        end
        StateRowLimit: begin
          last_in_tile_q <= row_sum >= RowSumW'(k_size_q);
          row_end_q <= row_sum >= RowSumW'(k_size_q) ? k_size_q : SizeW'(row_sum);
          last_row_q <= row_sum >= RowSumW'(k_size_q) && tile_q == tile_last_q;
        end
        StateRowBeats: begin
          index_left_q <= row_left_q;
          index_beat_q <= row_end_beat;
          book_left_q  <= row_books_q;
        end
        StateOffer: begin
          if (burst_take_i) begin
            case (burst_q.kind)
              KindBook: begin
                book_addr_q <= book_next;
                book_left_q <= book_left_q - 9'(burst_q.beats);
              end
              KindIndex: index_left_q <= index_left_next;
              default:   ;
            endcase
          end
        end
        StateRowNext: begin
          if (last_in_tile_q) begin
            tile_q <= tile_q + 11'd1;
            k_start_q <= '0;
            tile_half_q <= tile_next_q;
          end else begin
            k_start_q <= SizeW'(row_sum);
          end
        end
        default: ;
      endcase
    end
  end

  // Burst planning
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= '0;
    end else begin
      case (state_q)
        StateCopyPlan: begin
          burst_q.kind <= KindCopy;
          burst_q.addr <= copy_addr_q;
          burst_q.beats <= burst_beats(copy_addr_q[11:6], HalfW'(copy_left_q));
          burst_q.tb_addr <= tb_q;
          burst_q.half_last <= copy_odd_q && copy_left_q == 17'(burst_beats(
              copy_addr_q[11:6], HalfW'(copy_left_q)
          ));
          burst_q.matrix_end <= 1'b0;
        end
        StateBookPlan: begin
          burst_q.kind <= KindBook;
          burst_q.addr <= book_addr_q;
          burst_q.beats <= burst_beats(book_addr_q[11:6], HalfW'(book_left_q));
          burst_q.tb_addr <= '0;
          burst_q.half_last <= 1'b0;
          burst_q.matrix_end <= last_row_q && book_left_q == 9'(burst_beats(
              book_addr_q[11:6], HalfW'(book_left_q)
          ));
        end
        StateIndexPlan: begin
          burst_q.kind <= KindIndex;
          burst_q.addr <= index_addr_q;
          burst_q.beats <= burst_beats(index_addr_q[11:6], index_left_q);
          burst_q.tb_addr <= '0;
          burst_q.half_last <= 1'b0;
          burst_q.matrix_end <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  assign burst_valid_o = state_q == StateOffer;
  assign burst_o = burst_q;
  assign done_o = state_q == StateDone;

  // Checks
  `FN_ASSERT(take_only_offered_a, burst_take_i |-> burst_valid_o)
  `FN_ASSERT(burst_not_empty_a, burst_valid_o |-> burst_q.beats != '0)
  `FN_ASSERT(burst_in_page_a,
             burst_valid_o |-> 13'(burst_q.addr[11:0]) + (13'(burst_q.beats) << 6) <= 13'd4096)
  `FN_ASSERT(burst_aligned_a, burst_valid_o |-> burst_q.addr[5:0] == '0)
  `FN_ASSERT(start_when_idle_a, start_i |-> state_q inside {StateIdle, StateDone})
  `FN_ASSERT_KNOWN(state_known_a, state_q)

endmodule
