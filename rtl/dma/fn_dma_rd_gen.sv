// Burst generator of one context's LD commands. A command is walked as rows, each a run of words
// that may wrap inside a ring, and every row is cut into bursts of up to 16 beats that never cross
// 4 KB or the ring end. Ring streams reserve their destination words as bursts are made, so a burst
// only leaves when the ring has room.

`include "fn_assert.svh"

module fn_dma_rd_gen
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

    input logic abort_i,
    input logic ring_reset_i,
    input ring_ptr_t wb_release_i,
    input ring_ptr_t kvb_release_i,

    output logic      out_valid_o,
    input  logic      out_ready_i,
    output rd_burst_t out_o,
    output logic      busy_o
);

  typedef enum logic [2:0] {
    KindLoad2d,
    KindGather,
    KindWeights,
    KindKeys,
    KindValues
  } kind_e;

  typedef enum logic [2:0] {
    StateIdle,
    StateSetup,
    StateWindow,
    StateSpan,
    StateRow,
    StatePiece,
    StateEmpty
  } state_e;

  localparam int unsigned PosExtW = PosW + 2;
  localparam spad_addr_t KvbCtxBase = SpadKvbBase + spad_addr_t'(CTX) * spad_addr_t'(KvbCtxWords);

  state_e state_d, state_q;

  // Command
  kind_e kind_d, kind_q;
  epoch_t epoch_d, epoch_q;
  ext_addr_t ext_d, ext_q;
  move_ops_t move_ops;
  gather_ops_t gather_ops;
  weight_load_ops_t weight_ops;
  kv_load_ops_t kv_ops;
  logic [11:0] row_words_d, row_words_q;
  logic [23:0] rows_left_d, rows_left_q;
  tb_addr_t tb_stride_d, tb_stride_q;
  logic [23:0] total_words_d, total_words_q;
  step_t step_d, step_q;
  logic [3:0] cap_log2_d, cap_log2_q;
  logic head_dim_128_d, head_dim_128_q;
  gather_index_e gather_index_d, gather_index_q;
  logic [4:0] pitch_d, pitch_q;

  // Window of the KV streams, from the lowest lane position base + min(lane_offset)
  logic [LaneOffsetW-1:0] min_offset;
  logic [4:0] lift_d, lift_q;
  logic signed [PosExtW-1:0] window_low_d, window_low_q;
  pos_t window_start_d, window_start_q;
  pos_t window_end_d, window_end_q;
  pos_t span_d, span_q;

  // Row walk
  ext_addr_t row_ext_d, row_ext_q;
  ext_addr_t row_step_d, row_step_q;
  ext_addr_t row_ext_next;
  ext_addr_t row_index_d, row_index_q;
  tb_addr_t row_tb_d, row_tb_q;
  logic [2:0] lane_d, lane_q;
  pos_t position_d, position_q;
  ext_addr_t gather_base_d, gather_base_q;
  logic [12:0] tile_slot_d, tile_slot_q;
  logic [6:0] channel_d, channel_q;

  // Current row
  ext_addr_t piece_addr_d, piece_addr_q;
  ext_addr_t ring_base_d, ring_base_q;
  logic [15:0] ring_words_d, ring_words_q;
  logic [15:0] to_wrap_d, to_wrap_q;
  logic wrap_d, wrap_q;
  logic [23:0] remain_d, remain_q;
  spad_addr_t dest_addr_d, dest_addr_q;
  dest_e dest_d, dest_q;
  logic kv_row_d, kv_row_q;
  logic row_first_d, row_first_q;
  logic [KvSourceW-1:0] source_word_d, source_word_q;
  logic [4:0] shift_d, shift_q;
  logic [KvSourceW-1:0] source_words_d, source_words_q;
  logic last_row_d, last_row_q;

  // Ring room
  ring_ptr_t wb_reserved_d, wb_reserved_q, kvb_reserved_d, kvb_reserved_q;
  ring_ptr_t wb_room_d, wb_room_q, kvb_room_d, kvb_room_q;
  ring_ptr_t wb_release_q, wb_release_prev_q, kvb_release_q, kvb_release_prev_q;

  // Output register
  logic out_valid_d, out_valid_q;
  rd_burst_t out_d, out_q;

  logic accept, emit, out_free;
  logic [BeatsW-1:0] length;
  page_number_t next_page;
  logic [BeatsW-1:0] reserve;
  logic room_ok;
  ring_ptr_t room;
  logic [PageWordW:0] to_page;
  logic row_done;
  logic [4:0] words_log2;

  assign out_free = !out_valid_q || out_ready_i;
  assign cmd_ready_o = state_q == StateIdle && !abort_i;
  assign accept = cmd_valid_i && cmd_ready_o;
  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign busy_o = state_q != StateIdle || out_valid_q;

  assign move_ops = move_ops_t'(cmd_i.operands);
  assign gather_ops = gather_ops_t'(cmd_i.operands);
  assign weight_ops = weight_load_ops_t'(cmd_i.operands);
  assign kv_ops = kv_load_ops_t'(cmd_i.operands);

  // Words of one position in the V ring, as a power of two
  assign words_log2 = head_dim_128_q ? 5'd2 : 5'd1;

  // The next row and the next page are summed ahead of the selects that use them
  assign row_ext_next = row_ext_q + row_step_q;
  assign next_page = piece_addr_q[ExtAddrW-1:PageShift] + 1'b1;

  // Burst length
  assign to_page = (PageWordW + 1)'(PageWords) - {1'b0, piece_addr_q[PageWordW+4:5]};
  assign room = dest_q == DestWb ? wb_room_q : kvb_room_q;

  always_comb begin
    length = BeatsW'(LpBurstBeats);
    if (remain_q < 24'(length)) length = BeatsW'(remain_q);
    if (to_page < (PageWordW + 1)'(length)) length = BeatsW'(to_page);
    if (wrap_q && to_wrap_q < 16'(length)) length = BeatsW'(to_wrap_q);
    if (!kv_row_q && dest_q != DestTb && room < ring_ptr_t'(length)) length = BeatsW'(room);
  end

  assign reserve = kv_row_q ? (row_first_q ? BeatsW'(KvRowWords) : '0) :
                   (dest_q != DestTb ? length : '0);
  assign room_ok = kv_row_q ? (!row_first_q || room >= ring_ptr_t'(KvRowWords)) : length != '0;
  assign emit = state_q == StatePiece && out_free && room_ok && !abort_i;
  assign row_done = ring_ptr_t'(remain_q) == ring_ptr_t'(length);

  // Lowest lane offset of the step's lanes
  always_comb begin
    min_offset = step_i.region.lane_offset[0];
    for (int lane = 1; lane < TokenLanes; lane++) begin
      if (4'(lane) < step_i.tokens && step_i.region.lane_offset[lane] < min_offset) begin
        min_offset = step_i.region.lane_offset[lane];
      end
    end
  end

  // Command walk
  always_comb begin
    state_d = state_q;
    kind_d = kind_q;
    epoch_d = epoch_q;
    ext_d = ext_q;
    row_words_d = row_words_q;
    rows_left_d = rows_left_q;
    tb_stride_d = tb_stride_q;
    total_words_d = total_words_q;
    step_d = step_q;
    cap_log2_d = cap_log2_q;
    head_dim_128_d = head_dim_128_q;
    gather_index_d = gather_index_q;
    pitch_d = pitch_q;
    lift_d = lift_q;
    window_low_d = window_low_q;
    window_start_d = window_start_q;
    window_end_d = window_end_q;
    span_d = span_q;
    row_ext_d = row_ext_q;
    row_step_d = row_step_q;
    row_tb_d = row_tb_q;
    lane_d = lane_q;
    position_d = position_q;
    tile_slot_d = tile_slot_q;
    channel_d = channel_q;
    piece_addr_d = piece_addr_q;
    ring_base_d = ring_base_q;
    ring_words_d = ring_words_q;
    to_wrap_d = to_wrap_q;
    wrap_d = wrap_q;
    remain_d = remain_q;
    dest_addr_d = dest_addr_q;
    dest_d = dest_q;
    kv_row_d = kv_row_q;
    row_first_d = row_first_q;
    source_word_d = source_word_q;
    shift_d = shift_q;
    source_words_d = source_words_q;
    last_row_d = last_row_q;
    out_valid_d = out_valid_q && !out_ready_i;
    out_d = out_q;

    case (state_q)
      StateIdle: begin
        if (accept) begin
          state_d = StateSetup;
          epoch_d = cmd_i.epoch;
          ext_d = cmd_i.ext_addr;
          step_d = step_i;
          lift_d = 5'(KvSpareSlots + 1) + 5'(min_offset);
          cap_log2_d = kv_cap_log2_i;
          head_dim_128_d = kv_ops.head_dim[7];
          gather_index_d = gather_ops.index;
          pitch_d = gather_ops.pitch_log2;
          row_ext_d = cmd_i.ext_addr;
          row_step_d = ext_addr_t'(move_ops.ext_stride);
          case (cmd_i.opcode)
            OpGather: begin
              kind_d = KindGather;
              row_words_d = gather_ops.row_words;
              rows_left_d = 24'(step_i.tokens);
              tb_stride_d = gather_ops.tb_stride;
              row_tb_d = gather_ops.tb_addr;
            end
            OpWeightLoad: begin
              kind_d = KindWeights;
              total_words_d = weight_ops.words;
              rows_left_d = 24'd1;
            end
            OpKvLoad: begin
              kind_d = kv_ops.kind == KvKeys ? KindKeys : KindValues;
              rows_left_d = 24'd1;
              row_step_d = ext_addr_t'(1) << kv_cap_log2_i;
            end
            default: begin
              kind_d = KindLoad2d;
              row_words_d = move_ops.row_words;
              rows_left_d = 24'(move_ops.rows);
              tb_stride_d = move_ops.tb_stride;
              row_tb_d = move_ops.tb_addr;
            end
          endcase
        end
      end

      // Window low end p_min - W + 1 with W = C - 16, and the window end P + n
      StateSetup: begin
        state_d = StateWindow;
        window_low_d = PosExtW'(step_q.region.base) + PosExtW'(lift_q) -
            (PosExtW'(1) << cap_log2_q);
        window_end_d = step_q.position + pos_t'(step_q.tokens);
        lane_d = '0;
        position_d = step_q.region.base + pos_t'(step_q.region.lane_offset[0]);
      end

      StateWindow: begin
        state_d = StateSpan;
        window_start_d = (window_low_q < $signed({2'b00, step_q.floor})) ? step_q.floor :
            pos_t'(window_low_q);
      end

      // Rows of the command, or an empty command
      StateSpan: begin
        state_d = StateRow;
        span_d = window_end_q - window_start_q;
        tile_slot_d = 13'(window_start_q) & 13'((1 << cap_log2_q) - 1);
        channel_d = '0;
        case (kind_q)
          KindKeys: begin
            rows_left_d = 24'(((window_end_q - window_start_q) + pos_t'(KvTileSlots - 1)) >>
                              $clog2(KvTileSlots)) << (head_dim_128_q ? 7 : 6);
            if ($signed(window_end_q - window_start_q) <= 0) state_d = StateEmpty;
          end
          KindValues: begin
            if ($signed(window_end_q - window_start_q) <= 0) state_d = StateEmpty;
          end
          KindWeights: begin
            if (total_words_q == '0) state_d = StateEmpty;
          end
          default: begin
            if (rows_left_q == '0 || row_words_q == '0) state_d = StateEmpty;
          end
        endcase
      end

      // Load the next row into the piece registers
      StateRow: begin
        state_d = StatePiece;
        wrap_d = 1'b0;
        kv_row_d = 1'b0;
        row_first_d = 1'b0;
        source_word_d = '0;
        shift_d = '0;
        source_words_d = '0;
        last_row_d = rows_left_q == 24'd1;
        case (kind_q)
          KindGather: begin
            piece_addr_d = gather_base_q;
            remain_d = 24'(row_words_q);
            dest_addr_d = SpadTbBase | spad_addr_t'(row_tb_q);
            dest_d = DestTb;
            row_tb_d = row_tb_q + tb_stride_q;
            lane_d = lane_q + 1'b1;
            position_d = step_q.region.base + pos_t'(step_q.region.lane_offset[lane_q+1'b1]);
          end
          KindWeights: begin
            piece_addr_d = ext_q;
            remain_d = total_words_q;
            dest_addr_d = SpadWbBase | spad_addr_t'(wb_reserved_q[$clog2(WbRingWords)-1:0]);
            dest_d = DestWb;
          end
          KindValues: begin
            ring_base_d = ext_q;
            piece_addr_d = ext_q + (ext_addr_t'(tile_slot_q) << (words_log2 + 5'd5));
            to_wrap_d = (16'(1) << (5'(cap_log2_q) + words_log2)) -
                (16'(tile_slot_q) << words_log2);
            ring_words_d = 16'(1) << (5'(cap_log2_q) + words_log2);
            wrap_d = 1'b1;
            remain_d = 24'(span_q) << words_log2;
            dest_addr_d = KvbCtxBase | spad_addr_t'(kvb_reserved_q[$clog2(KvbRingWords)-1:0]);
            dest_d = DestKvb;
          end
          KindKeys: begin
            ring_base_d = row_ext_q;
            ring_words_d = 16'(1) << (cap_log2_q - 4'd5);
            piece_addr_d = row_ext_q + ext_addr_t'({tile_slot_q[12:5], 5'd0});
            to_wrap_d = (16'(1) << (cap_log2_q - 4'd5)) - 16'(tile_slot_q[12:5]);
            wrap_d = 1'b1;
            kv_row_d = 1'b1;
            row_first_d = 1'b1;
            shift_d = tile_slot_q[4:0];
            source_words_d = tile_slot_q[4:0] != '0 ? KvSourceW'(KvSourceWords) :
                KvSourceW'(KvRowWords);
            remain_d = 24'(source_words_d);
            dest_addr_d = KvbCtxBase | spad_addr_t'(kvb_reserved_q[$clog2(KvbRingWords)-1:0]);
            dest_d = DestKvb;

            // Channel rows of a tile, then the next tile
            if (channel_q == (head_dim_128_q ? 7'd127 : 7'd63)) begin
              channel_d   = '0;
              row_ext_d   = ext_q;
              tile_slot_d = (tile_slot_q + 13'(KvTileSlots)) & 13'((1 << cap_log2_q) - 1);
            end else begin
              channel_d = channel_q + 1'b1;
              row_ext_d = row_ext_next;
            end
          end
          default: begin
            piece_addr_d = row_ext_q;
            remain_d = 24'(row_words_q);
            dest_addr_d = SpadTbBase | spad_addr_t'(row_tb_q);
            dest_d = DestTb;
            row_ext_d = row_ext_next;
            row_tb_d = row_tb_q + tb_stride_q;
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
          out_d.kv_row = kv_row_q;
          out_d.row_first = row_first_q;
          out_d.spad_addr = dest_addr_q;
          out_d.dest = dest_q;
          out_d.source_word = source_word_q;
          out_d.shift = shift_q;
          out_d.source_words = source_words_q;
          out_d.unit_words = kv_row_q ? BeatsW'(KvRowWords) : length;
          out_d.unit_last = last_row_q && (kv_row_q ? row_first_q : row_done);

          // Advance inside the row
          if (wrap_q && to_wrap_q == 16'(length)) begin
            piece_addr_d = ring_base_q;
            to_wrap_d = ring_words_q;
          end else begin
            piece_addr_d = burst_end(piece_addr_q, next_page, length);
            to_wrap_d = to_wrap_q - 16'(length);
          end
          remain_d = remain_q - 24'(length);
          if (!kv_row_q) dest_addr_d = dest_add(dest_addr_q, dest_q, 16'(length));
          source_word_d = source_word_q + KvSourceW'(length);
          row_first_d   = 1'b0;

          if (row_done) begin
            rows_left_d = rows_left_q - 1'b1;
            state_d = last_row_q ? StateIdle : StateRow;
          end
        end
      end

      // A command without words still posts its completion
      StateEmpty: begin
        if (out_free) begin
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

  // Gather row address, one row ahead of its use. The row index is registered as the walk
  // moves to its lane, and the base follows a cycle later.
  assign row_index_d = gather_index_d == GatherByPosition ? ext_addr_t'(position_d) :
      ext_addr_t'(step_d.token_ids[lane_d]);
  assign gather_base_d = ext_q + (row_index_q << pitch_q);

  // Ring reservations and room
  always_comb begin
    wb_reserved_d = wb_reserved_q;
    kvb_reserved_d = kvb_reserved_q;
    wb_room_d = wb_room_q + (wb_release_q - wb_release_prev_q);
    kvb_room_d = kvb_room_q + (kvb_release_q - kvb_release_prev_q);
    if (emit && dest_q == DestWb) begin
      wb_reserved_d = wb_reserved_q + ring_ptr_t'(reserve);
      wb_room_d = wb_room_d - ring_ptr_t'(reserve);
    end
    if (emit && dest_q == DestKvb) begin
      kvb_reserved_d = kvb_reserved_q + ring_ptr_t'(reserve);
      kvb_room_d = kvb_room_d - ring_ptr_t'(reserve);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      out_valid_q <= 1'b0;
      wb_reserved_q <= '0;
      kvb_reserved_q <= '0;
      wb_room_q <= ring_ptr_t'(WbRingWords);
      kvb_room_q <= ring_ptr_t'(KvbRingWords);
      wb_release_q <= '0;
      wb_release_prev_q <= '0;
      kvb_release_q <= '0;
      kvb_release_prev_q <= '0;
    end else begin
      state_q <= state_d;
      out_valid_q <= out_valid_d;
      if (ring_reset_i) begin
        wb_reserved_q <= '0;
        kvb_reserved_q <= '0;
        wb_room_q <= ring_ptr_t'(WbRingWords);
        kvb_room_q <= ring_ptr_t'(KvbRingWords);
        wb_release_q <= '0;
        wb_release_prev_q <= '0;
        kvb_release_q <= '0;
        kvb_release_prev_q <= '0;
      end else begin
        wb_reserved_q <= wb_reserved_d;
        kvb_reserved_q <= kvb_reserved_d;
        wb_room_q <= wb_room_d;
        kvb_room_q <= kvb_room_d;
        wb_release_q <= wb_release_i;
        wb_release_prev_q <= wb_release_q;
        kvb_release_q <= kvb_release_i;
        kvb_release_prev_q <= kvb_release_q;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    kind_q <= kind_d;
    epoch_q <= epoch_d;
    ext_q <= ext_d;
    row_words_q <= row_words_d;
    rows_left_q <= rows_left_d;
    tb_stride_q <= tb_stride_d;
    total_words_q <= total_words_d;
    step_q <= step_d;
    cap_log2_q <= cap_log2_d;
    head_dim_128_q <= head_dim_128_d;
    gather_index_q <= gather_index_d;
    pitch_q <= pitch_d;
    lift_q <= lift_d;
    window_low_q <= window_low_d;
    window_start_q <= window_start_d;
    window_end_q <= window_end_d;
    span_q <= span_d;
    row_ext_q <= row_ext_d;
    row_step_q <= row_step_d;
    row_index_q <= row_index_d;
    row_tb_q <= row_tb_d;
    lane_q <= lane_d;
    position_q <= position_d;
    gather_base_q <= gather_base_d;
    tile_slot_q <= tile_slot_d;
    channel_q <= channel_d;
    piece_addr_q <= piece_addr_d;
    ring_base_q <= ring_base_d;
    ring_words_q <= ring_words_d;
    to_wrap_q <= to_wrap_d;
    wrap_q <= wrap_d;
    remain_q <= remain_d;
    dest_addr_q <= dest_addr_d;
    dest_q <= dest_d;
    kv_row_q <= kv_row_d;
    row_first_q <= row_first_d;
    source_word_q <= source_word_d;
    shift_q <= shift_d;
    source_words_q <= source_words_d;
    last_row_q <= last_row_d;
    out_q <= out_d;
  end

  // Checks
  `FN_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_i)
  `FN_ASSERT(ld_opcode_a,
             accept |-> cmd_i.opcode inside {OpLoad2d, OpGather, OpWeightLoad, OpKvLoad})
  `FN_ASSERT(kv_head_dim_a,
             accept && cmd_i.opcode == OpKvLoad |-> kv_ops.head_dim inside {8'd64, 8'd128})
  `FN_ASSERT(
      kv_cap_a,
      accept && cmd_i.opcode == OpKvLoad |-> 32'(kv_cap_log2_i) inside {[KvCapLog2Min : KvCapLog2Max]})
  if (CTX != 1'b0) begin : g_draft_checks
    `FN_ASSERT(no_weights_in_draft_a, accept |-> cmd_i.opcode != OpWeightLoad)
  end
  `FN_ASSERT(room_never_negative_a, !wb_room_q[RingPtrW-1] && !kvb_room_q[RingPtrW-1])
  `FN_ASSERT(
      burst_in_page_a,
      emit |-> {1'b0, piece_addr_q[PageWordW+4:5]} + (PageWordW + 1)'(length) <= (PageWordW + 1)'(PageWords))
  `FN_ASSERT(out_hold_a, out_valid_o && !out_ready_i && !abort_i |=> out_valid_o)
  `FN_ASSERT(out_stable_a, out_valid_o && !out_ready_i && !abort_i |=> $stable(out_o))

endmodule
