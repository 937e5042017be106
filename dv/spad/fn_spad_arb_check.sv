// Bank arbitration check of the scratchpad, bound to its request stages

module fn_spad_arb_check
  import fn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumSpadLanes-1:0] head_valid_i,
    input logic [NumSpadLanes-1:0][6:0] head_bank_i,
    input logic [NumSpadLanes-1:0] granted_i
);

  localparam int NumBanks = TbBanks + 2 * WbBanksPerHalf + 2 * KvbBanksPerHalf;
  localparam int FirstRingBank = TbBanks;

  int errors = 0;
  longint checks = 0;
  int last_served[NumBanks];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (last_served[bank]) last_served[bank] = -1;
    end else begin
      logic [NumSpadLanes-1:0] asking[NumBanks];
      logic [NumSpadLanes-1:0] any_grant;
      foreach (asking[bank]) asking[bank] = '0;
      any_grant = '0;
      for (int lane = 0; lane < NumSpadLanes; lane++) begin
        if (head_valid_i[lane]) begin
          if (int'(head_bank_i[lane]) >= NumBanks) begin
            errors++;
            $error("lane %0d asks for bank %0d", lane, head_bank_i[lane]);
          end else begin
            asking[head_bank_i[lane]][lane] = 1'b1;
          end
        end
      end

      for (int bank = 0; bank < NumBanks; bank++) begin
        logic [NumSpadLanes-1:0] granted;
        int first, lanes, winner;
        bit dma_first;
        granted = asking[bank] & granted_i;
        any_grant |= granted;
        if (asking[bank] == '0) continue;
        first = bank < FirstRingBank ? 0 : LaneDmaRead;
        lanes = NumSpadLanes - first;
        dma_first = bank >= FirstRingBank && asking[bank][LaneDmaWrite1:LaneDmaWrite0] != '0;
        winner = -1;
        if (dma_first) begin
          winner = asking[bank][LaneDmaWrite0] ? LaneDmaWrite0 : LaneDmaWrite1;
        end else if (last_served[bank] >= 0) begin
          for (int step = 1; step <= lanes && winner < 0; step++) begin
            int lane;
            lane = first + (last_served[bank] - first + step) % lanes;
            if (asking[bank][lane]) winner = lane;
          end
        end

        if (winner >= 0 ? granted != (NumSpadLanes'(1) << winner) : !$onehot(granted)) begin
          errors++;
          $error("bank %0d granted lanes %b of %b, expected lane %0d", bank, granted, asking[bank],
                 winner);
        end
        if (winner >= 0 && $countones(asking[bank]) > 1) checks++;
        if (!dma_first) begin
          for (int lane = 0; lane < NumSpadLanes; lane++) begin
            if (granted[lane]) last_served[bank] = lane;
          end
        end
      end
      if ((granted_i & ~any_grant) != '0) begin
        errors++;
        $error("lanes %b granted without a request", granted_i & ~any_grant);
      end
    end
  end

endmodule
