// Private types of the DMA
package fn_dma_pkg;

  import fn_pkg::*;
  import fn_axi_pkg::*;

  // Read managers and their trackers
  localparam int unsigned NumReadPorts = 2;
  localparam int unsigned SlotsPerPort = MaxOutstanding;
  localparam int unsigned SlotW = $clog2(SlotsPerPort);
  localparam int unsigned BeatsW = $clog2(LpBurstBeats) + 1;
  localparam int unsigned BeatIndexW = $clog2(LpBurstBeats);
  localparam logic [2:0] LpBeatSize = 3'd5;
  localparam logic [3:0] AxCache = 4'b0011;
  localparam logic [2:0] AxProt = 3'b000;

  // Queue of each DMA write lane
  localparam int unsigned LaneDepth = 8;
  // Beats of a write lane taken by the scratchpad and not yet reported written
  localparam int unsigned WrittenDepth = 4;
  localparam int unsigned WrittenCountW = $clog2(WrittenDepth + 1);

  // Words of a 4 KB page
  localparam int unsigned PageWords = 4096 / WordBytes;
  localparam int unsigned PageWordW = $clog2(PageWords);
  localparam int unsigned PageShift = PageWordW + $clog2(WordBytes);
  localparam int unsigned PageNumberW = ExtAddrW - PageShift;
  typedef logic [PageNumberW-1:0] page_number_t;

  // In-order landing of read units, per context
  localparam int unsigned UnitsPerCtx = 64;
  localparam int unsigned UnitW = $clog2(UnitsPerCtx);

  // K rows: five source words realigned into four KVB words
  localparam int unsigned KvRows = 32;
  localparam int unsigned KvRowW = $clog2(KvRows);
  localparam int unsigned KvRowWords = 4;
  localparam int unsigned KvSourceWords = 5;
  localparam int unsigned KvSourceW = 3;
  localparam int unsigned KvTileSlots = 128;

  // Store bursts in flight
  localparam int unsigned WriteSlots = MaxOutstanding;
  localparam int unsigned WriteSlotW = $clog2(WriteSlots);

  // Ring sizes in words
  localparam int unsigned WbRingWords = WbWords;
  localparam int unsigned KvbRingWords = KvbCtxWords;

  // Destination of read data, which also sets how its word address wraps
  typedef enum logic [1:0] {
    DestTb  = 2'd0,
    DestWb  = 2'd1,
    DestKvb = 2'd2
  } dest_e;

  // Next word of a destination, wrapping inside the TB or inside a ring
  function automatic spad_addr_t dest_add(spad_addr_t base, dest_e dest, logic [15:0] words);
    spad_addr_t mask;
    case (dest)
      DestWb:  mask = spad_addr_t'(WbRingWords - 1);
      DestKvb: mask = spad_addr_t'(KvbRingWords - 1);
      default: mask = spad_addr_t'(TbWords - 1);
    endcase
    return (base & ~mask) | ((base + words) & mask);
  endfunction

  // Read burst from a generator or client to the issue stage
  typedef struct packed {
    rd_client_e client;
    ctx_t ctx;
    epoch_t epoch;
    ext_addr_t addr;
    logic [BeatsW-1:0] beats;  // 0 for an empty command: a unit with no burst
    logic kv_row;  // beats go to the K realigner
    logic row_first;  // first burst of a K row: takes a row and a unit
    spad_addr_t spad_addr;
    dest_e dest;
    logic [KvSourceW-1:0] source_word;
    logic [4:0] shift;
    logic [KvSourceW-1:0] source_words;
    logic [BeatsW-1:0] unit_words;
    logic unit_last;  // last unit of its command
    logic [ProgAddrW-2:0] index;
    logic hist_part;
  } rd_burst_t;

  // What a read tracker remembers of its burst
  typedef struct packed {
    rd_client_e client;
    ctx_t ctx;
    epoch_t epoch;
    ext_addr_t addr;
    logic kv_row;
    spad_addr_t spad_addr;
    dest_e dest;
    logic [KvRowW-1:0] row;
    logic [KvSourceW-1:0] source_word;
    logic [UnitW-1:0] unit;
    logic [ProgAddrW-2:0] index;
    logic hist_part;
  } rd_tracker_t;

  // One scratchpad write of the DMA, with the landing it reports
  typedef struct packed {
    spad_req_t req;
    logic write;  // clear for old-epoch data, which only reports its unit
    logic done;  // last word of its unit
    logic error;  // some beat of the unit had an error response
    ctx_t ctx;
    logic [UnitW-1:0] unit;
  } lane_beat_t;

  // Landing report of a beat that waits for the scratchpad to write it
  typedef struct packed {
    ctx_t ctx;
    logic [UnitW-1:0] unit;
    logic done;
    logic error;
  } landing_t;

  // K row kept by the realigner
  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    spad_addr_t spad_addr;
    logic [4:0] shift;
    logic [KvSourceW-1:0] source_words;
    logic [UnitW-1:0] unit;
  } kv_row_t;

  // Program beat to the fetch client
  typedef struct packed {
    ctx_t ctx;
    logic [ProgAddrW-2:0] index;
    word_t data;
    logic error;
  } prog_beat_t;

  // Write data sources
  typedef enum logic [1:0] {
    SourceWords   = 2'd0,  // whole TB words
    SourceKeys    = 2'd1,  // bytes of one K channel row of a TB word
    SourceHistory = 2'd2   // token-history entries held by the history client
  } wr_source_e;

  // Write burst from a store generator or the history client
  typedef struct packed {
    rd_client_e client;
    ctx_t ctx;
    epoch_t epoch;
    ext_addr_t addr;
    logic [BeatsW-1:0] beats;
    wr_source_e source;
    tb_addr_t tb_addr;
    logic [4:0] byte_offset;  // keys: first byte written in the beat
    logic [1:0] key_row;  // keys: which eight bytes of the TB word
    logic [2:0] first_lane;  // keys: first token lane of the piece
    logic [3:0] lanes;  // keys: token lanes in the piece
    logic hist_part;
    logic unit_last;
  } wr_burst_t;

  // Write beat plan, one per W beat
  typedef struct packed {
    wr_source_e source;
    logic [4:0] byte_offset;
    logic [1:0] key_row;
    logic [2:0] first_lane;
    logic [3:0] lanes;
    logic hist_part;
    logic last;
  } wr_beat_t;

  // Address after a burst that ends inside its page or at its end. Only the word offset takes
  // the beats, and the page number takes the carry from the next page number given.
  function automatic ext_addr_t burst_end(ext_addr_t addr, page_number_t next_page,
                                          logic [BeatsW-1:0] beats);
    logic [PageWordW:0] offset;
    offset = {1'b0, addr[PageShift-1:PageShift-PageWordW]} + (PageWordW + 1)'(beats);
    return {
      offset[PageWordW] ? next_page : addr[ExtAddrW-1:PageShift],
      offset[PageWordW-1:0],
      addr[PageShift-PageWordW-1:0]
    };
  endfunction

  function automatic logic resp_error(resp_e resp);
    return resp == RespSlverr || resp == RespDecerr;
  endfunction

  function automatic fault_cause_e resp_cause(resp_e resp);
    return resp == RespDecerr ? FaultAxiDecerr : FaultAxiSlverr;
  endfunction

endpackage
