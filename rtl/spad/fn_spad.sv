// Banked scratchpad: TB, WB and KVB behind one crossbar of client lanes.
// Words are interleaved across banks on their low address bits, and every bank grants one lane a
// cycle, the DMA write lanes first in the WB and KVB and round robin elsewhere. A read returns two
// cycles after its grant, so each lane sees its responses in request order.

`include "fn_assert.svh"

module fn_spad
  import fn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic      [NumSpadLanes-1:0] req_valid_i,
    output logic      [NumSpadLanes-1:0] req_ready_o,
    input  spad_req_t [NumSpadLanes-1:0] req_i,
    output logic      [NumSpadLanes-1:0] rsp_valid_o,
    output spad_rsp_t [NumSpadLanes-1:0] rsp_o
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
  localparam int unsigned NumOtherLanes = NumSpadLanes - NumDmaLanes;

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

  // Bank and row of every lane's request
  bank_t [NumSpadLanes-1:0] lane_bank;
  row_t  [NumSpadLanes-1:0] lane_row;

  always_comb begin
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      spad_addr_t addr, offset;
      addr   = req_i[lane].addr;
      offset = '0;
      if (addr < SpadWbBase) begin
        lane_bank[lane] = bank_t'(addr[$clog2(TbBanks)-1:0]);
        lane_row[lane]  = row_t'(addr[$clog2(TbWords)-1:$clog2(TbBanks)]);
      end else if (addr < SpadKvbBase) begin
        offset = addr - SpadWbBase;
        lane_bank[lane] = bank_t'(FirstWbBank) +
            bank_t'({offset[$clog2(WbWords)-1], offset[$clog2(WbBanksPerHalf)-1:0]});
        lane_row[lane] = row_t'(offset[$clog2(WbHalfWords)-1:$clog2(WbBanksPerHalf)]);
      end else begin
        offset = addr - SpadKvbBase;
        lane_bank[lane] = bank_t'(FirstKvbBank) +
            bank_t'({offset[$clog2(KvbWords)-1], offset[$clog2(KvbBanksPerHalf)-1:0]});
        lane_row[lane] = row_t'(offset[$clog2(KvbCtxWords)-1:$clog2(KvbBanksPerHalf)]);
      end
    end
  end

  // Banks
  logic [NumBanks-1:0][NumSpadLanes-1:0] grant;
  word_t [NumBanks-1:0] bank_read_data;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam int unsigned Depth = bank < FirstWbBank ? TbBankWords :
        (bank < FirstKvbBank ? WbBankWords : KvbBankWords);
    localparam int unsigned DepthW = $clog2(Depth);

    logic [NumSpadLanes-1:0] request;
    logic [$clog2(NumSpadLanes)-1:0] winner;
    logic enable, write;
    logic [DepthW-1:0] row;
    word_t write_data;

    for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_request
      assign request[lane] = req_valid_i[lane] && lane_bank[lane] == bank_t'(bank);
    end

    if (bank >= FirstWbBank) begin : g_dma_first
      // The DMA lanes win in the rings, so returning read data never waits for a bank
      logic [NumOtherLanes-1:0] other_grant;
      logic [$clog2(NumOtherLanes)-1:0] other_index;
      logic dma_request;

      assign dma_request = |request[NumDmaLanes-1:0];

      fn_arb_rr #(
          .N(NumOtherLanes)
      ) u_arb (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .request_i    (request[NumSpadLanes-1:NumDmaLanes]),
          .accept_i     (!dma_request && |request[NumSpadLanes-1:NumDmaLanes]),
          .grant_o      (other_grant),
          .grant_index_o(other_index)
      );

      always_comb begin
        grant[bank] = '0;
        if (request[LaneDmaWrite0]) begin
          grant[bank][LaneDmaWrite0] = 1'b1;
          winner = ($clog2(NumSpadLanes))'(LaneDmaWrite0);
        end else if (request[LaneDmaWrite1]) begin
          grant[bank][LaneDmaWrite1] = 1'b1;
          winner = ($clog2(NumSpadLanes))'(LaneDmaWrite1);
        end else begin
          grant[bank][NumSpadLanes-1:NumDmaLanes] = other_grant;
          winner = ($clog2(NumSpadLanes))'(other_index) + ($clog2(NumSpadLanes))'(NumDmaLanes);
        end
      end
    end else begin : g_round_robin
      logic [NumSpadLanes-1:0] rr_grant;
      logic [$clog2(NumSpadLanes)-1:0] rr_index;

      fn_arb_rr #(
          .N(NumSpadLanes)
      ) u_arb (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .request_i    (request),
          .accept_i     (|request),
          .grant_o      (rr_grant),
          .grant_index_o(rr_index)
      );

      assign grant[bank] = rr_grant;
      assign winner = rr_index;
    end

    // Granted request
    always_comb begin
      write_data = '0;
      for (int lane = 0; lane < NumSpadLanes; lane++) begin
        if (WriteLanes[lane] && grant[bank][lane]) write_data |= req_i[lane].wdata;
      end
    end

    assign enable = |grant[bank];
    assign write = WriteLanes[winner] && req_i[winner].write;
    assign row = DepthW'(lane_row[winner]);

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

    `FN_ASSERT_ONEHOT0(grant_onehot_a, grant[bank])
    `FN_ASSERT(grant_when_requested_a, |request |-> enable)
  end

  // Ready and read responses
  logic [NumSpadLanes-1:0] read_q, read_d;
  logic [NumSpadLanes-1:0] rsp_valid_q;
  spad_rsp_t [NumSpadLanes-1:0] rsp_q;

  always_comb begin
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      req_ready_o[lane] = rst_ni && grant[lane_bank[lane]][lane];
      read_d[lane] = ReadLanes[lane] && req_valid_i[lane] && req_ready_o[lane] &&
          !req_i[lane].write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      read_q <= read_d;
      rsp_valid_q <= read_q;
    end
  end

  for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_response
    if (ReadLanes[lane]) begin : g_read
      bank_t read_bank_q;

      always_ff @(posedge clk_i) begin
        read_bank_q <= lane_bank[lane];
        if (read_q[lane]) rsp_q[lane].rdata <= bank_read_data[read_bank_q];
      end
    end else begin : g_write
      assign rsp_q[lane] = '0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Checks
  for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_checks
    `FN_ASSERT(mapped_a, req_valid_i[lane] |-> req_i[lane].addr < SpadEnd)
    `FN_ASSERT(lane_direction_a,
               req_valid_i[lane] |-> (req_i[lane].write ? WriteLanes[lane] : ReadLanes[lane]))
    `FN_ASSERT_KNOWN(valid_known_a, req_valid_i[lane])
    `FN_ASSERT_KNOWN(address_known_a, req_valid_i[lane] ? req_i[lane].addr : '0)
  end
  `FN_COVER(
      dma_beats_tensor_c,
      req_valid_i[LaneDmaWrite0] && req_valid_i[LaneTensorW0] && !req_ready_o[LaneTensorW0] && lane_bank[LaneDmaWrite0] == lane_bank[LaneTensorW0])

endmodule
