// Private types and sizes of the tensor engine
package fn_tensor_pkg;
  import fn_pkg::*;
  import fn_fp_pkg::*;

  // Command slots
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SlotW = 2;

  // Array geometry
  localparam int unsigned GroupChannels = 128;
  localparam int unsigned GroupLog2 = 7;
  localparam int unsigned LaneW = 7;
  localparam int unsigned TileW = 11;
  localparam int unsigned GroupCountW = 8;
  localparam int unsigned AccW = 32;
  localparam int unsigned ProductW = 16;
  localparam int unsigned HoldCountW = 8;

  // Weight and activation supply
  localparam int unsigned WeightReadLanes = 4;
  localparam int unsigned LaneFifoDepth = 8;
  localparam int unsigned LaneCountW = $clog2(LaneFifoDepth + 1);
  localparam int unsigned ActFifoDepth = 8;
  localparam int unsigned ActCountW = $clog2(ActFifoDepth + 1);
  localparam int unsigned ActTagDepth = 16;
  localparam int unsigned ActTagCountW = $clog2(ActTagDepth + 1);
  localparam int unsigned RowsPerActWord = 4;
  localparam int unsigned ActRowW = TokenLanes * 8;
  localparam int unsigned WordsPerKW = 3;

  // Group scales: eight words of sixteen FP16 scales per group, two groups queued
  localparam int unsigned ScaleWords = 8;
  localparam int unsigned ScalesPerWord = 16;
  localparam int unsigned ScaleQueueWords = 16;
  localparam int unsigned ScaleCountW = $clog2(ScaleQueueWords + 1);

  // Drain output
  localparam int unsigned OutFifoDepth = 16;
  localparam int unsigned CreditW = $clog2(OutFifoDepth + 1);

  // Rings seen by the engine: WB, then the KVB half of each context
  localparam int unsigned NumRings = 1 + NumCtx;
  localparam int unsigned RingW = 2;
  localparam int unsigned WbHalfLog2 = 13;
  localparam int unsigned KvbSlotLog2 = 11;
  localparam int unsigned WbIndexW = 14;
  localparam int unsigned KvbIndexW = 12;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [SlotW:0] slot_ptr_t;
  typedef logic [RingW-1:0] ring_t;
  typedef logic [TileW-1:0] tile_t;
  typedef logic signed [7:0] operand_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic [WordsPerKW-1:0] words_per_k_t;
  typedef logic [GroupCountW-1:0] group_count_t;

  // One accepted MATMUL, with the counts derived at intake
  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    weight_src_e src;
    weight_fmt_e fmt;
    group_mode_e group_mode;
    scale_mode_e scale_mode;
    out_mode_e out_mode;
    tb_addr_t act_addr;
    tb_addr_t act_scale_addr;
    tb_addr_t dest_addr;
    logic [15:0] scale;
    size_t k;
    size_t n;
    tile_t tiles;
    group_count_t groups;
    words_per_k_t words_per_k;
    ring_ptr_t total_words;
    logic has_ring;
    ring_t ring;
  } matmul_t;

  // Hold bank contents, fixed when a group is captured
  typedef struct packed {
    slot_t slot;
    tile_t tile;
    logic  first_group;
    logic  last_group;
    logic  final_group;
    logic  marker;
    logic  uses_queue;
  } capture_t;

  // Control of one array cycle
  typedef struct packed {
    logic add;
    logic first;
    logic capture;
    capture_t meta;
  } mac_ctrl_t;

  // One hold lane moving through the drain
  typedef struct packed {
    logic valid;
    logic marker;
    slot_t slot;
    logic [LaneW-1:0] lane;
    size_t channel;
    logic first_group;
    logic last_group;
    logic retire;
    logic credit;
  } drain_meta_t;

  // Drain output queue entry, without its data word
  typedef struct packed {
    slot_t slot;
    logic write;
    logic retire;
    tb_addr_t addr;
  } out_entry_t;

  // Activation lane read kinds
  typedef enum logic [1:0] {
    ActReadRows  = 2'd0,
    ActReadScale = 2'd1,
    ActReadTable = 2'd2
  } act_read_e;

  typedef struct packed {
    act_read_e kind;
    slot_t slot;
  } act_tag_t;

  // Scale words in a group stream come from the stream only for the WB source
  function automatic logic uses_scale_queue(scale_mode_e mode, weight_src_e src);
    return mode == ScaleTable || (mode == ScaleInStream && src == WeightFromWb);
  endfunction

  // Ring pointer a lies before b, across the wrap
  function automatic logic ptr_before(ring_ptr_t a, ring_ptr_t b);
    ring_ptr_t difference;
    difference = a - b;
    return difference[RingPtrW-1];
  endfunction

endpackage
