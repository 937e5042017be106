// Private types and sizes of the draft decompressor
package fn_vqdec_pkg;

  import fn_pkg::*;
  import fn_axi_pkg::*;

  // NMS read manager
  localparam int unsigned NumTrackers = 16;
  localparam int unsigned TrackerW = 4;
  localparam int unsigned BeatCountW = 5;
  localparam int unsigned BeatBytesLog2 = 6;
  localparam logic [2:0] NmBeatSize = 3'd6;
  localparam logic [3:0] NmCache = 4'b0011;

  // Index FIFO and codebook FIFO, in 64-byte beats
  localparam int unsigned IndexDepth = 256;
  localparam int unsigned IndexPtrW = 9;
  localparam int unsigned BookDepth = 128;
  localparam int unsigned BookPtrW = 8;

  // Lookup lanes and their codebook RAMs (two slots of 256 entries, four entries a word)
  localparam int unsigned Lanes = 32;
  localparam int unsigned LaneWordW = 64;
  localparam int unsigned LaneDepth = 128;
  localparam int unsigned LaneAddrW = 7;
  localparam int unsigned EntryW = 16;

  // Matrices waiting in the stream, and pending words per context
  localparam int unsigned NumMatrices = 4;
  localparam int unsigned MatrixPtrW = 3;
  localparam int unsigned PendingW = 12;
  localparam int unsigned CopyQueueDepth = 8;
  // Copy words of a write lane taken by the scratchpad and not yet written
  localparam int unsigned UnwrittenDepth = 4;

  typedef enum logic [1:0] {
    KindCopy  = 2'd0,
    KindIndex = 2'd1,
    KindBook  = 2'd2
  } kind_e;

  // Burst offered by a context's generator
  typedef struct packed {
    kind_e kind;
    addr_t addr;
    logic [BeatCountW-1:0] beats;
    tb_addr_t tb_addr;
    logic half_last;
    logic matrix_end;
  } burst_t;

  // Outstanding burst
  typedef struct packed {
    logic valid;
    logic stale;
    logic error;
    ctx_t ctx;
    epoch_t epoch;
    kind_e kind;
    addr_t addr;
    logic [IndexPtrW-2:0] position;
    tb_addr_t tb_addr;
    logic half_last;
    logic [TrackerW-1:0] beat;
    logic [TrackerW-1:0] last_beat;
  } tracker_t;

  // Draft matrix as the codebook writer and the lookup walk it
  typedef struct packed {
    logic [SizeW-1:0] k_last;
    logic [10:0] tile_last;
    logic [SizeW-1:0] span_mask;
    logic [2:0] lanes_log2;
  } matrix_t;

  // Copy word waiting for a scratchpad write lane
  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    spad_addr_t addr;
    word_t data;
  } copy_word_t;

endpackage
