// Burst generator of one context's ST commands.
// STORE2D and a V append are rows of whole words, cut at 16 beats and at 4 KB. A K append writes
// the n new slots of every channel row, one beat with byte strobes for the slots inside one
// 32-byte word, and a second beat when the slots run into the next word or wrap the ring.

`include "fn_assert.svh"

module fn_dma_wr_gen
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
#(
    parameter logic CTX = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        cmd_valid_i,
    output logic        cmd_ready_o,
    input  cmd_t        cmd_i,
    input  step_t       step_i,
    input  logic  [3:0] kv_cap_log2_i,
    input  logic        abort_i,

    output logic      out_valid_o,
    input  logic      out_ready_i,
    output wr_burst_t out_o,
    output logic      busy_o
);

  typedef enum logic [1:0] {
    KindStore,
    KindKeys,
    KindValues
  } kind_e;

  typedef enum logic [2:0] {
    StateIdle,
    StateSetup,
    StateRow,
    StatePiece,
    StateEmpty
  } state_e;

  state_e state_d, state_q;
  kind_e kind_d, kind_q;
  epoch_t epoch_d, epoch_q;
  ext_addr_t ext_d, ext_q;
  logic [11:0] row_words_d, row_words_q;
  logic [11:0] rows_left_d, rows_left_q;
  tb_addr_t tb_stride_d, tb_stride_q;
  logic [3:0] tokens_d, tokens_q;
  logic [3:0] cap_log2_d, cap_log2_q;
  logic head_dim_128_d, head_dim_128_q;
  logic [12:0] slot_d, slot_q;
  logic [3:0] first_lanes_d, first_lanes_q;

  ext_addr_t row_ext_d, row_ext_q;
  ext_addr_t row_step_d, row_step_q;
  ext_addr_t row_ext_next;
  page_number_t next_page;
  tb_addr_t row_tb_d, row_tb_q;
  logic [6:0] channel_d, channel_q;

  ext_addr_t piece_addr_d, piece_addr_q;
  ext_addr_t second_addr_d, second_addr_q;
  logic [11:0] remain_d, remain_q;
  tb_addr_t piece_tb_d, piece_tb_q;
  logic [4:0] byte_offset_d, byte_offset_q;
  logic [1:0] key_row_d, key_row_q;
  logic [2:0] first_lane_d, first_lane_q;
  logic [3:0] lanes_d, lanes_q;
  logic second_d, second_q;
  logic last_row_d, last_row_q;

  logic out_valid_d, out_valid_q;
  wr_burst_t out_d, out_q;

  kv_append_ops_t kv_ops;
  move_ops_t move_ops;
  logic accept, emit, piece_done;
  logic [BeatsW-1:0] length;
  logic [PageWordW:0] to_page;
  logic [1:0] words_log2;
  logic [12:0] cap_mask;
  logic [12:0] second_slot;

  assign kv_ops = kv_append_ops_t'(cmd_i.operands);
  assign move_ops = move_ops_t'(cmd_i.operands);
  assign cmd_ready_o = state_q == StateIdle && !abort_i;
  assign accept = cmd_valid_i && cmd_ready_o;
  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign busy_o = state_q != StateIdle || out_valid_q;

  assign words_log2 = head_dim_128_q ? 2'd2 : 2'd1;
  assign cap_mask = 13'((1 << cap_log2_q) - 1);
  assign second_slot = (slot_q + 13'(first_lanes_q)) & cap_mask;
  assign to_page = (PageWordW + 1)'(PageWords) - {1'b0, piece_addr_q[PageWordW+4:5]};

  // The next row and the next page are summed ahead of the selects that use them
  assign row_ext_next = row_ext_q + row_step_q;
  assign next_page = piece_addr_q[ExtAddrW-1:PageShift] + 1'b1;

  always_comb begin
    length = BeatsW'(LpBurstBeats);
    if (kind_q == KindKeys) length = BeatsW'(1);
    if (remain_q < 12'(length)) length = BeatsW'(remain_q);
    if (to_page < (PageWordW + 1)'(length)) length = BeatsW'(to_page);
  end

  assign emit = state_q == StatePiece && (!out_valid_q || out_ready_i) && !abort_i;
  assign piece_done = kind_q == KindKeys ? !second_q : remain_q == 12'(length);

  always_comb begin
    state_d = state_q;
    kind_d = kind_q;
    epoch_d = epoch_q;
    ext_d = ext_q;
    row_words_d = row_words_q;
    rows_left_d = rows_left_q;
    tb_stride_d = tb_stride_q;
    tokens_d = tokens_q;
    cap_log2_d = cap_log2_q;
    head_dim_128_d = head_dim_128_q;
    slot_d = slot_q;
    first_lanes_d = first_lanes_q;
    row_ext_d = row_ext_q;
    row_step_d = row_step_q;
    row_tb_d = row_tb_q;
    channel_d = channel_q;
    piece_addr_d = piece_addr_q;
    second_addr_d = second_addr_q;
    remain_d = remain_q;
    piece_tb_d = piece_tb_q;
    byte_offset_d = byte_offset_q;
    key_row_d = key_row_q;
    first_lane_d = first_lane_q;
    lanes_d = lanes_q;
    second_d = second_q;
    last_row_d = last_row_q;
    out_valid_d = out_valid_q && !out_ready_i;
    out_d = out_q;

    case (state_q)
      StateIdle: begin
        if (accept) begin
          state_d = StateSetup;
          epoch_d = cmd_i.epoch;
          ext_d = cmd_i.ext_addr;
          row_ext_d = cmd_i.ext_addr;
          row_step_d = kv_ops.kind == KvKeys && cmd_i.opcode == OpKvAppend ?
              ext_addr_t'(1) << kv_cap_log2_i : ext_addr_t'(move_ops.ext_stride);
          tokens_d = step_i.tokens;
          cap_log2_d = kv_cap_log2_i;
          head_dim_128_d = kv_ops.head_dim[7];
          slot_d = 13'(step_i.position) & 13'((1 << kv_cap_log2_i) - 1);
          channel_d = '0;
          if (cmd_i.opcode == OpKvAppend) begin
            kind_d = kv_ops.kind == KvKeys ? KindKeys : KindValues;
            row_tb_d = kv_ops.tb_addr;
            rows_left_d = kv_ops.kind == KvKeys ? 12'(kv_ops.head_dim) : 12'(step_i.tokens);
            row_words_d = 12'(kv_ops.head_dim) >> 5;
          end else begin
            kind_d = KindStore;
            row_tb_d = move_ops.tb_addr;
            rows_left_d = move_ops.rows;
            row_words_d = move_ops.row_words;
            tb_stride_d = move_ops.tb_stride;
          end
        end
      end

      // Slots of the new tokens that share the first word
      StateSetup: begin
        state_d = (rows_left_q == '0 || row_words_q == '0 || (kind_q != KindStore && tokens_q == '0))
            ? StateEmpty : StateRow;
        first_lanes_d = tokens_q;
        if (6'd32 - 6'(slot_q[4:0]) < 6'(tokens_q)) first_lanes_d = 4'(6'd32 - 6'(slot_q[4:0]));
      end

      StateRow: begin
        state_d = StatePiece;
        last_row_d = rows_left_q == 12'd1;
        case (kind_q)
          KindKeys: begin
            piece_addr_d = row_ext_q + ext_addr_t'({slot_q[12:5], 5'd0});
            second_addr_d = row_ext_q + ext_addr_t'(second_slot);
            remain_d = 12'd1;
            piece_tb_d = row_tb_q + tb_addr_t'(channel_q[6:2]);
            byte_offset_d = slot_q[4:0];
            key_row_d = channel_q[1:0];
            first_lane_d = '0;
            lanes_d = first_lanes_q;
            second_d = first_lanes_q < tokens_q;
            channel_d = channel_q + 1'b1;
            row_ext_d = row_ext_next;
          end
          KindValues: begin
            piece_addr_d = ext_q + (ext_addr_t'(slot_q) << (words_log2 + 3'd5));
            remain_d = 12'(1) << words_log2;
            piece_tb_d = row_tb_q;
            row_tb_d = row_tb_q + (tb_addr_t'(1) << words_log2);
            slot_d = (slot_q + 1'b1) & cap_mask;
            second_d = 1'b0;
          end
          default: begin
            piece_addr_d = row_ext_q;
            remain_d = row_words_q;
            piece_tb_d = row_tb_q;
            row_ext_d = row_ext_next;
            row_tb_d = row_tb_q + tb_stride_q;
            second_d = 1'b0;
          end
        endcase
      end

      StatePiece: begin
        if (emit) begin
          out_valid_d = 1'b1;
          out_d = '0;
          out_d.client = ClientData;
          out_d.ctx = CTX;
          out_d.epoch = epoch_q;
          out_d.addr = piece_addr_q;
          out_d.beats = length;
          out_d.source = kind_q == KindKeys ? SourceKeys : SourceWords;
          out_d.tb_addr = piece_tb_q;
          out_d.byte_offset = byte_offset_q;
          out_d.key_row = key_row_q;
          out_d.first_lane = first_lane_q;
          out_d.lanes = lanes_q;
          out_d.unit_last = last_row_q && piece_done;

          if (kind_q == KindKeys) begin
            // The rest of the slots start a word, possibly at the ring start
            piece_addr_d = second_addr_q;
            byte_offset_d = '0;
            first_lane_d = 3'(lanes_q);
            lanes_d = tokens_q - lanes_q;
            second_d = 1'b0;
          end else begin
            piece_addr_d = burst_end(piece_addr_q, next_page, length);
            piece_tb_d = piece_tb_q + tb_addr_t'(length);
            remain_d = remain_q - 12'(length);
          end

          if (piece_done) begin
            rows_left_d = rows_left_q - 1'b1;
            state_d = last_row_q ? StateIdle : StateRow;
          end
        end
      end

      StateEmpty: begin
        if (!out_valid_q || out_ready_i) begin
          out_valid_d = 1'b1;
          out_d = '0;
          out_d.client = ClientData;
          out_d.ctx = CTX;
          out_d.epoch = epoch_q;
          out_d.unit_last = 1'b1;
          state_d = StateIdle;
        end
      end

      default: state_d = StateIdle;
    endcase

    if (abort_i) begin
      state_d = StateIdle;
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      out_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    kind_q <= kind_d;
    epoch_q <= epoch_d;
    ext_q <= ext_d;
    row_words_q <= row_words_d;
    rows_left_q <= rows_left_d;
    tb_stride_q <= tb_stride_d;
    tokens_q <= tokens_d;
    cap_log2_q <= cap_log2_d;
    head_dim_128_q <= head_dim_128_d;
    slot_q <= slot_d;
    first_lanes_q <= first_lanes_d;
    row_ext_q <= row_ext_d;
    row_step_q <= row_step_d;
    row_tb_q <= row_tb_d;
    channel_q <= channel_d;
    piece_addr_q <= piece_addr_d;
    second_addr_q <= second_addr_d;
    remain_q <= remain_d;
    piece_tb_q <= piece_tb_d;
    byte_offset_q <= byte_offset_d;
    key_row_q <= key_row_d;
    first_lane_q <= first_lane_d;
    lanes_q <= lanes_d;
    second_q <= second_d;
    last_row_q <= last_row_d;
    out_q <= out_d;
  end

  // Checks
  `FN_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_i)
  `FN_ASSERT(st_opcode_a, accept |-> cmd_i.opcode inside {OpStore2d, OpKvAppend})
  `FN_ASSERT(append_head_dim_a,
             accept && cmd_i.opcode == OpKvAppend |-> kv_ops.head_dim inside {8'd64, 8'd128})
  `FN_ASSERT(append_tokens_a,
             accept && cmd_i.opcode == OpKvAppend |-> step_i.tokens inside {[1 : TokenLanes]})
  `FN_ASSERT(out_hold_a, out_valid_o && !out_ready_i && !abort_i |=> out_valid_o)
  `FN_ASSERT(out_stable_a, out_valid_o && !out_ready_i && !abort_i |=> $stable(out_o))

endmodule
