// Banked scratchpad: TB, WB and KVB behind one crossbar of client lanes.
// Words are interleaved across banks on their low address bits. Every lane enters a request stage
// of two entries, and each bank grants one stage head a cycle, the DMA write lanes first in the
// WB and KVB and round robin elsewhere. A read returns two cycles after its grant and a write
// pulses wr_done_o one cycle after it, in request order on each lane. A bank gates its read word
// onto each lane with a select registered from its grant, and the gated words are ORed group by
// group, so a bank's data is used only beside it.

`include "fn_assert.svh"

module fn_spad
  import fn_pkg::*;
#(
    // Words per bank at most. A smaller value is for layout trials only: it keeps every bank,
    // lane and arbiter, and the rows above it alias.
    parameter int unsigned BANK_DEPTH_MAX = TbWords / TbBanks
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic      [NumSpadLanes-1:0] req_valid_i,
    output logic      [NumSpadLanes-1:0] req_ready_o,
    input  spad_req_t [NumSpadLanes-1:0] req_i,
    output logic      [NumSpadLanes-1:0] rsp_valid_o,
    output spad_rsp_t [NumSpadLanes-1:0] rsp_o,
    output logic      [NumSpadLanes-1:0] wr_done_o
);

  localparam int unsigned WbBanks = 2 * WbBanksPerHalf;
  localparam int unsigned KvbBanks = 2 * KvbBanksPerHalf;
  localparam int unsigned NumBanks = TbBanks + WbBanks + KvbBanks;
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned FirstWbBank = TbBanks;
  localparam int unsigned FirstKvbBank = TbBanks + WbBanks;
  localparam int unsigned TbBankWords = TbWords / TbBanks;
  localparam int unsigned WbBankWords = WbWords / WbBanks;
  localparam int unsigned KvbBankWords = KvbWords / KvbBanks;
  localparam int unsigned RowW = $clog2(TbBankWords);
  localparam int unsigned NumDmaLanes = 2;

  // Read answers are ORed in groups of eight neighbouring banks, two groups to a column
  localparam int unsigned GroupBanks = 8;
  localparam int unsigned NumGroups = NumBanks / GroupBanks;
  localparam int unsigned NumColumns = NumGroups / 2;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;

  // Lanes that read and lanes that write
  localparam logic [NumSpadLanes-1:0] WriteLanes =
      (NumSpadLanes'(1) << LaneDmaWrite0) | (NumSpadLanes'(1) << LaneDmaWrite1) |
      (NumSpadLanes'(1) << LaneDraftWrite0) | (NumSpadLanes'(1) << LaneDraftWrite1) |
      (NumSpadLanes'(1) << LaneTensorOut) | (NumSpadLanes'(1) << LaneVecWrite0) |
      (NumSpadLanes'(1) << LaneVecWrite1) | (NumSpadLanes'(1) << LaneRotWrite0) |
      (NumSpadLanes'(1) << LaneRotWrite1);
  localparam logic [NumSpadLanes-1:0] ReadLanes = ~WriteLanes;

  // Regions each lane reaches: the tensor engine's weight lanes read only the WB and KVB, the DMA
  // write lanes reach every region, and the other lanes work in the TB only. A bank takes
  // requests only from the lanes that reach it, which keeps its arbiter, its write data select
  // and each read lane's answer select to the banks that lane can use.
  localparam logic [NumSpadLanes-1:0] RingReadLanes =
      (NumSpadLanes'(1) << LaneTensorW0) | (NumSpadLanes'(1) << LaneTensorW1) |
      (NumSpadLanes'(1) << LaneTensorW2) | (NumSpadLanes'(1) << LaneTensorW3);
  localparam logic [NumSpadLanes-1:0] RingLanes =
      RingReadLanes | (NumSpadLanes'(1) << LaneDmaWrite0) | (NumSpadLanes'(1) << LaneDmaWrite1);
  localparam logic [NumSpadLanes-1:0] TbLanes = ~RingReadLanes;

  // A staged request: bank and row are decoded before the stage, so the banks see flops
  typedef struct packed {
    bank_t bank;
    row_t  row;
  } place_t;

  typedef struct packed {
    place_t place;
    word_t  wdata;
  } write_entry_t;

  // Requests are taken only once the out-of-reset flag is set, never while in reset
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Bank and row of every lane's incoming request
  place_t [NumSpadLanes-1:0] lane_place;

  always_comb begin
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      spad_addr_t addr, offset;
      addr   = req_i[lane].addr;
      offset = '0;
      if (addr < SpadWbBase) begin
        lane_place[lane].bank = bank_t'(addr[$clog2(TbBanks)-1:0]);
        lane_place[lane].row  = row_t'(addr[$clog2(TbWords)-1:$clog2(TbBanks)]);
      end else if (addr < SpadKvbBase) begin
        offset = addr - SpadWbBase;
        lane_place[lane].bank = bank_t'(FirstWbBank) +
            bank_t'({offset[$clog2(WbWords)-1], offset[$clog2(WbBanksPerHalf)-1:0]});
        lane_place[lane].row = row_t'(offset[$clog2(WbHalfWords)-1:$clog2(WbBanksPerHalf)]);
      end else begin
        offset = addr - SpadKvbBase;
        lane_place[lane].bank = bank_t'(FirstKvbBank) +
            bank_t'({offset[$clog2(KvbWords)-1], offset[$clog2(KvbBanksPerHalf)-1:0]});
        lane_place[lane].row = row_t'(offset[$clog2(KvbCtxWords)-1:$clog2(KvbBanksPerHalf)]);
      end
    end
  end

  // Request stages: a main register, which takes part in the arbitration, and a skid register,
  // which catches the request taken in the cycle the main register loses its bank. A lane is
  // ready while its skid register is empty, so a granted head is replaced in the same cycle and a
  // lane that wins every cycle moves one request a cycle.
  logic [NumSpadLanes-1:0] stage_in_ready, head_valid, granted;
  place_t [NumSpadLanes-1:0] head_place;
  word_t  [NumSpadLanes-1:0] head_wdata;

  for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_stage
    if (WriteLanes[lane]) begin : g_write
      write_entry_t in_entry, head_entry;

      assign in_entry = '{place: lane_place[lane], wdata: req_i[lane].wdata};

      fn_skid #(
          .WIDTH($bits(write_entry_t))
      ) u_stage (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (req_valid_i[lane] && enable_q),
          .in_ready_o (stage_in_ready[lane]),
          .in_data_i  (in_entry),
          .out_valid_o(head_valid[lane]),
          .out_ready_i(granted[lane]),
          .out_data_o (head_entry)
      );

      assign head_place[lane] = head_entry.place;
      assign head_wdata[lane] = head_entry.wdata;
    end else begin : g_read
      fn_skid #(
          .WIDTH($bits(place_t))
      ) u_stage (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (req_valid_i[lane] && enable_q),
          .in_ready_o (stage_in_ready[lane]),
          .in_data_i  (lane_place[lane]),
          .out_valid_o(head_valid[lane]),
          .out_ready_i(granted[lane]),
          .out_data_o (head_place[lane])
      );

      assign head_wdata[lane] = '0;
    end
  end

  assign req_ready_o = stage_in_ready & {NumSpadLanes{enable_q}};

  // Banks
  logic [NumBanks-1:0][NumSpadLanes-1:0] grant, answer_select;
  word_t [NumBanks-1:0] bank_read_data;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam int unsigned RegionDepth = bank < FirstWbBank ? TbBankWords :
        (bank < FirstKvbBank ? WbBankWords : KvbBankWords);
    localparam int unsigned Depth = RegionDepth < BANK_DEPTH_MAX ? RegionDepth : BANK_DEPTH_MAX;
    localparam int unsigned DepthW = $clog2(Depth);

    localparam logic [NumSpadLanes-1:0] Reach = bank < FirstWbBank ? TbLanes : RingLanes;

    logic [NumSpadLanes-1:0] request;
    logic enable, write;
    logic [DepthW-1:0] row;
    word_t write_data;

    for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_request
      if (Reach[lane]) begin : g_reach
        assign request[lane] = head_valid[lane] && head_place[lane].bank == bank_t'(bank);
      end else begin : g_out
        assign request[lane] = 1'b0;
      end
    end

    // The DMA lanes win in the rings, so returning read data never waits long for a bank
    fn_spad_arb #(
        .N    (NumSpadLanes),
        .FIXED(bank >= FirstWbBank ? NumDmaLanes : 0)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .request_i(request),
        .grant_o  (grant[bank])
    );

    // Granted request, selected by the one-hot grant
    always_comb begin
      write_data = '0;
      row = '0;
      for (int lane = 0; lane < NumSpadLanes; lane++) begin
        if (Reach[lane] && WriteLanes[lane] && grant[bank][lane]) write_data |= head_wdata[lane];
        if (Reach[lane] && grant[bank][lane]) row |= DepthW'(head_place[lane].row);
      end
    end

    assign enable = |grant[bank];
    assign write  = |(grant[bank] & WriteLanes & Reach);

    fn_ram_1p #(
        .WIDTH(WordW),
        .DEPTH(Depth)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .request_i   (enable),
        .write_i     (write),
        .address_i   (row),
        .write_data_i(write_data),
        .read_data_o (bank_read_data[bank])
    );

    // The grant of a read is exactly the bank that answers its lane in the next cycle
    logic [NumSpadLanes-1:0] answer_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        answer_q <= '0;
      end else begin
        answer_q <= grant[bank] & ReadLanes;
      end
    end

    assign answer_select[bank] = answer_q;

    `FN_ASSERT_ONEHOT0(grant_onehot_a, grant[bank])
    `FN_ASSERT(grant_when_requested_a, |request |-> enable)
  end

  // Read words gated by their selects, ORed by group and then by column. The group and column
  // answers are kept, because synthesis would otherwise regroup each OR across the floorplan and
  // carry every bank's read word to distant groups.
  word_t [NumGroups-1:0][NumSpadLanes-1:0] group_answer;

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    localparam int unsigned FirstBank = group * GroupBanks;
    localparam logic [NumSpadLanes-1:0] Reach = FirstBank < FirstWbBank ? TbLanes : RingLanes;

    for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_lane
      if (ReadLanes[lane] && Reach[lane]) begin : g_read
        (* keep *) word_t answer;

        always_comb begin
          answer = '0;
          for (int index = 0; index < GroupBanks; index++) begin
            if (answer_select[FirstBank+index][lane]) answer |= bank_read_data[FirstBank+index];
          end
        end

        assign group_answer[group][lane] = answer;
      end else begin : g_none
        assign group_answer[group][lane] = '0;
      end
    end
  end

  word_t [NumColumns-1:0][NumSpadLanes-1:0] column_answer;

  for (genvar column = 0; column < NumColumns; column++) begin : g_column
    localparam logic [NumSpadLanes-1:0] Reach =
        2 * column * GroupBanks < FirstWbBank ? TbLanes : RingLanes;

    for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_lane
      if (ReadLanes[lane] && Reach[lane]) begin : g_read
        (* keep *) word_t answer;

        assign answer = group_answer[2*column][lane] | group_answer[2*column+1][lane];
        assign column_answer[column][lane] = answer;
      end else begin : g_none
        assign column_answer[column][lane] = '0;
      end
    end
  end

  // A head leaves its stage when its bank grants it. The DMA lanes win every ring bank they ask
  // for, lane 0 before lane 1, so their ring grants are decoded beside their stages, and only the
  // TB arbiters lie on the loop from a DMA head back to its stage.
  localparam logic [NumSpadLanes-1:0] DmaLanes = NumSpadLanes'((1 << NumDmaLanes) - 1);

  logic [NumDmaLanes-1:0] dma_in_ring, dma_ring_granted, dma_ring_grants;

  for (genvar lane = 0; lane < NumDmaLanes; lane++) begin : g_dma_ring
    assign dma_in_ring[lane] = head_valid[lane] && head_place[lane].bank >= bank_t'(FirstWbBank) &&
        head_place[lane].bank < bank_t'(NumBanks);
  end

  assign dma_ring_granted[0] = dma_in_ring[0];
  assign dma_ring_granted[1] = dma_in_ring[1] &&
      !(dma_in_ring[0] && head_place[0].bank == head_place[1].bank);

  always_comb begin
    granted = '0;
    dma_ring_grants = '0;
    for (int bank = 0; bank < FirstWbBank; bank++) begin
      granted |= grant[bank];
    end
    for (int bank = FirstWbBank; bank < NumBanks; bank++) begin
      granted |= grant[bank] & ~DmaLanes;
      dma_ring_grants |= grant[bank][NumDmaLanes-1:0];
    end
    granted[NumDmaLanes-1:0] |= dma_ring_granted;
  end

  // Read responses and write completions
  logic [NumSpadLanes-1:0] read_q;
  logic [NumSpadLanes-1:0] rsp_valid_q;
  logic [NumSpadLanes-1:0] wr_done_q;
  spad_rsp_t [NumSpadLanes-1:0] rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      rsp_valid_q <= '0;
      wr_done_q <= '0;
    end else begin
      read_q <= granted & ReadLanes;
      rsp_valid_q <= read_q;
      wr_done_q <= granted & WriteLanes;
    end
  end

  // Each read lane takes the OR of the column answers
  for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_response
    if (ReadLanes[lane]) begin : g_read
      word_t answer;

      always_comb begin
        answer = '0;
        for (int column = 0; column < NumColumns; column++) begin
          answer |= column_answer[column][lane];
        end
      end

      always_ff @(posedge clk_i) begin
        if (read_q[lane]) rsp_q[lane].rdata <= answer;
      end
    end else begin : g_write
      assign rsp_q[lane] = '0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign wr_done_o = wr_done_q;

  // Checks
  for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_checks
    `FN_ASSERT(mapped_a, req_valid_i[lane] |-> req_i[lane].addr < SpadEnd)
    `FN_ASSERT(lane_direction_a,
               req_valid_i[lane] |-> (req_i[lane].write ? WriteLanes[lane] : ReadLanes[lane]))
    `FN_ASSERT(
        region_a,
        req_valid_i[lane] |-> (req_i[lane].addr < SpadWbBase ? TbLanes[lane] : RingLanes[lane]))
    `FN_ASSERT(granted_head_a, granted[lane] |-> head_valid[lane])
    `FN_ASSERT_KNOWN(valid_known_a, req_valid_i[lane])
    `FN_ASSERT_KNOWN(address_known_a, req_valid_i[lane] ? req_i[lane].addr : '0)
  end
  `FN_ASSERT(dma_ring_grant_a, dma_ring_grants == dma_ring_granted)
  `FN_COVER(
      dma_beats_tensor_c,
      head_valid[LaneDmaWrite0] && head_valid[LaneTensorW0] && !granted[LaneTensorW0] && head_place[LaneDmaWrite0].bank == head_place[LaneTensorW0].bank)
  for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_answer_checks
    logic [NumBanks-1:0] answering;

    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_answering
      assign answering[bank] = answer_select[bank][lane];
    end

    `FN_ASSERT_ONEHOT0(one_answer_a, answering)
    `FN_ASSERT(answer_when_read_a, read_q[lane] == |answering)
  end
  `FN_COVER(stage_full_c, head_valid[LaneDmaWrite1] && !req_ready_o[LaneDmaWrite1] && enable_q)

endmodule
