// AXI4 and AXI4-Lite channel types of the Felting-NPU ports
package fn_axi_pkg;

  localparam int unsigned AddrW = 40;
  localparam int unsigned LpDataW = 256;
  localparam int unsigned NmDataW = 512;
  localparam int unsigned LpIdW = 7;
  localparam int unsigned NmIdW = 5;
  localparam int unsigned LiteAddrW = 12;
  localparam int unsigned LiteDataW = 32;
  localparam int unsigned MaxOutstanding = 16;
  localparam int unsigned LpBurstBeats = 16;
  localparam int unsigned NmBurstBeats = 16;

  typedef logic [AddrW-1:0] addr_t;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } resp_e;

  localparam logic [1:0] BurstIncr = 2'b01;

  // Read ID clients on the LPDDR managers
  typedef enum logic [1:0] {
    ClientData    = 2'd0,
    ClientProgram = 2'd1,
    ClientHistory = 2'd2
  } rd_client_e;

  // LPDDR read ID: owning context, client, tracker slot
  typedef struct packed {
    logic ctx;
    rd_client_e client;
    logic [3:0] slot;
  } lp_id_t;

  // AXI4 address channel
  typedef struct packed {
    lp_id_t id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } lp_ax_t;

  typedef struct packed {
    lp_id_t id;
    logic [LpDataW-1:0] data;
    resp_e resp;
    logic last;
  } lp_r_t;

  typedef struct packed {
    logic [LpDataW-1:0] data;
    logic [LpDataW/8-1:0] strb;
    logic last;
  } lp_w_t;

  typedef struct packed {
    lp_id_t id;
    resp_e  resp;
  } lp_b_t;

  // LPDDR read manager bundles
  typedef struct packed {
    lp_ax_t ar;
    logic   ar_valid;
    logic   r_ready;
  } lp_rd_req_t;

  typedef struct packed {
    logic  ar_ready;
    lp_r_t r;
    logic  r_valid;
  } lp_rd_rsp_t;

  // LPDDR write manager bundles
  typedef struct packed {
    lp_ax_t aw;
    logic   aw_valid;
    lp_w_t  w;
    logic   w_valid;
    logic   b_ready;
  } lp_wr_req_t;

  typedef struct packed {
    logic  aw_ready;
    logic  w_ready;
    lp_b_t b;
    logic  b_valid;
  } lp_wr_rsp_t;

  // Near-memory store read manager
  typedef struct packed {
    logic [NmIdW-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } nm_ar_t;

  typedef struct packed {
    logic [NmIdW-1:0] id;
    logic [NmDataW-1:0] data;
    resp_e resp;
    logic last;
  } nm_r_t;

  typedef struct packed {
    nm_ar_t ar;
    logic   ar_valid;
    logic   r_ready;
  } nm_rd_req_t;

  typedef struct packed {
    logic  ar_ready;
    nm_r_t r;
    logic  r_valid;
  } nm_rd_rsp_t;

  // AXI4-Lite
  typedef struct packed {
    logic [LiteAddrW-1:0] addr;
    logic [2:0] prot;
  } lite_ax_t;

  typedef struct packed {
    logic [LiteDataW-1:0]   data;
    logic [LiteDataW/8-1:0] strb;
  } lite_w_t;

  typedef struct packed {
    logic [LiteDataW-1:0] data;
    resp_e resp;
  } lite_r_t;

  typedef struct packed {
    lite_ax_t aw;
    logic aw_valid;
    lite_w_t w;
    logic w_valid;
    logic b_ready;
    lite_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } lite_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    resp_e b_resp;
    logic b_valid;
    logic ar_ready;
    lite_r_t r;
    logic r_valid;
  } lite_rsp_t;

endpackage
