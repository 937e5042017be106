// Scratchpad crossbar testbench: every lane against every bank it reaches, checked at the ports
`timescale 1ns / 1ps

module tb_fn_spad_xbar;
  import fn_pkg::*;

  localparam longint WatchdogCycles = 400000;
  localparam int MaxReports = 30;
  localparam int MaxHeadWait = 400;
  localparam int NumBanks = TbBanks + 2 * WbBanksPerHalf + 2 * KvbBanksPerHalf;
  localparam int FirstWbBank = TbBanks;
  localparam int FirstKvbBank = TbBanks + 2 * WbBanksPerHalf;
  localparam int RingBanks = NumBanks - TbBanks;
  localparam int TbRows = TbWords / TbBanks;
  localparam int RingRows = WbHalfWords / WbBanksPerHalf;
  localparam int SetRows = 14;
  localparam int RoundCycles = 4;
  localparam int SweepRounds = 2 * RingBanks;
  localparam int HistoryDepth = 8;
  localparam int NumPairs = 7;

  // Grants are known from the answers, so the arbitration of cycle c is checked in cycle c + 3
  localparam int Lag = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;

  always #1.3 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxReports) $error("[%0d] %s", cycle, message);
  endfunction

  // Lanes
  localparam logic [NumSpadLanes-1:0] WriteLanes =
      (NumSpadLanes'(1) << LaneDmaWrite0) | (NumSpadLanes'(1) << LaneDmaWrite1) |
      (NumSpadLanes'(1) << LaneDraftWrite0) | (NumSpadLanes'(1) << LaneDraftWrite1) |
      (NumSpadLanes'(1) << LaneTensorOut) | (NumSpadLanes'(1) << LaneVecWrite0) |
      (NumSpadLanes'(1) << LaneVecWrite1) | (NumSpadLanes'(1) << LaneRotWrite0) |
      (NumSpadLanes'(1) << LaneRotWrite1);
  localparam logic [NumSpadLanes-1:0] RingReadLanes =
      (NumSpadLanes'(1) << LaneTensorW0) | (NumSpadLanes'(1) << LaneTensorW1) |
      (NumSpadLanes'(1) << LaneTensorW2) | (NumSpadLanes'(1) << LaneTensorW3);
  localparam logic [NumSpadLanes-1:0] DmaLanes =
      (NumSpadLanes'(1) << LaneDmaWrite0) | (NumSpadLanes'(1) << LaneDmaWrite1);

  logic [NumSpadLanes-1:0] req_valid = '0;
  logic [NumSpadLanes-1:0] req_ready, rsp_valid, wr_done;
  spad_req_t [NumSpadLanes-1:0] req = '0;
  spad_rsp_t [NumSpadLanes-1:0] rsp;

  fn_spad u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .wr_done_o  (wr_done)
  );

  // Address map
  function automatic bit reaches(int lane, int bank);
    if (bank < TbBanks) return !RingReadLanes[lane];
    return RingReadLanes[lane] || DmaLanes[lane];
  endfunction

  function automatic int bank_of(spad_addr_t addr);
    if (addr < SpadWbBase) return int'(addr[4:0]);
    if (addr < SpadKvbBase) return FirstWbBank + int'({addr[13], addr[3:0]});
    return FirstKvbBank + int'({addr[12], addr[2:0]});
  endfunction

  function automatic spad_addr_t addr_of(int bank, int row);
    int index;
    if (bank < FirstWbBank) return SpadTbBase + spad_addr_t'(row * TbBanks + bank);
    if (bank < FirstKvbBank) begin
      index = bank - FirstWbBank;
      return SpadWbBase + spad_addr_t'((index / WbBanksPerHalf) * WbHalfWords +
                                       row * WbBanksPerHalf + index % WbBanksPerHalf);
    end
    index = bank - FirstKvbBank;
    return SpadKvbBase + spad_addr_t'((index / KvbBanksPerHalf) * KvbCtxWords +
                                      row * KvbBanksPerHalf + index % KvbBanksPerHalf);
  endfunction

  // Words name their write: the low slice is a bijection of the write's number, and every other
  // slice mixes it with the word address, the lane and the slice index
  function automatic logic [31:0] mix32(logic [31:0] value);
    value ^= value >> 16;
    value *= 32'h7feb352d;
    value ^= value >> 15;
    value *= 32'h846ca68b;
    value ^= value >> 16;
    return value;
  endfunction

  function automatic word_t make_word(int unsigned id, spad_addr_t addr, int lane);
    word_t word;
    word[31:0] = mix32(id);
    for (int slice = 1; slice < WordW / 32; slice++) begin
      word[32*slice+:32] = mix32(word[31:0] ^ {addr, 8'(lane), 8'(slice)});
    end
    return word;
  endfunction

  // Model
  typedef struct {
    bit write;
    spad_addr_t addr;
    int bank;
    word_t data;
    int unsigned id;
    longint taken;
    longint grant;
    int unsigned floor;
    bit close;
    bit exact;
  } request_t;

  typedef struct {
    int lane;
    spad_addr_t addr;
    longint grant;
    int unsigned version;
  } made_t;

  request_t stage[NumSpadLanes][$];
  int resolved[NumSpadLanes];
  made_t made[int unsigned];
  int unsigned id_of[logic [31:0]];
  int unsigned next_id = 1;
  word_t word_model[spad_addr_t];
  word_t maybe[spad_addr_t][$];
  int unsigned version[spad_addr_t];
  longint reported_at[spad_addr_t];
  logic [NumSpadLanes-1:0] ready_history[HistoryDepth];
  bit in_reset = 1'b1;
  longint check_from = 0;

  // Heads waiting on a TB bank, and the lanes that won it meanwhile
  longint wait_taken[NumSpadLanes];
  int wait_cycles[NumSpadLanes];
  logic [NumSpadLanes-1:0] wait_passed[NumSpadLanes];

  // Results
  longint read_checks = 0, exact_checks = 0, unknown_reads = 0, close_reads = 0, late_reads = 0;
  longint maybe_reads = 0, ready_checks = 0, contended_grants = 0, fair_checks = 0;
  longint priority_checks = 0, dma_race_checks = 0, bank_cycles = 0;
  int unsigned taken_count[NumSpadLanes];
  int unsigned ready_lows[NumSpadLanes];
  int unsigned read_seen[NumSpadLanes][NumBanks];
  int unsigned write_seen[NumSpadLanes][NumBanks];
  int pair_low[NumPairs] = '{7, 15, 23, 31, FirstWbBank + 15, FirstKvbBank - 1, FirstKvbBank + 7};
  longint pair_reads[NumPairs];
  longint pair_writes[NumPairs];

  // Traffic
  typedef enum int {
    Idle,
    Fill,
    Sweep,
    Uniform,
    Boundary,
    Hot,
    Stream
  } pattern_e;

  pattern_e pattern = Idle;
  int unsigned offer_pct = 50;
  int unsigned dma_pct = 50;
  int unsigned sweep_pct = 100;
  longint sweep_start = 0;
  int set_rows[2][SetRows];
  int tb_position[NumSpadLanes];
  int ring_position[NumSpadLanes];
  int tb_writers[$];
  spad_addr_t fill_queue[NumSpadLanes][$];
  spad_addr_t hot_words[2][$];
  int boundary_banks[2][$];
  int unsigned stream_pos[NumSpadLanes];
  bit offer_exact[NumSpadLanes];

  function automatic int row_in_set(int bank);
    return set_rows[bank>=TbBanks][$urandom_range(SetRows-1)];
  endfunction

  // Region of a lane's next request: 0 for the TB, 1 for the WB and KVB
  function automatic int pick_region(int lane);
    if (RingReadLanes[lane]) return 1;
    if (DmaLanes[lane]) return $urandom_range(1);
    return 0;
  endfunction

  function automatic bit sweep_request(int lane, longint offered, output spad_addr_t addr);
    longint round = (offered - sweep_start) / RoundCycles;
    int step = int'(round % RingBanks);
    int bank;
    if (round >= SweepRounds) return 1'b0;
    if ((offered - sweep_start) % RoundCycles != 0 && $urandom_range(99) >= sweep_pct) return 1'b0;
    // Every lane has a bank of its own in every round: the DMA write lanes sweep the TB in the
    // first half and the WB and KVB in the second
    if (RingReadLanes[lane] || (DmaLanes[lane] && round >= RingBanks)) begin
      bank = FirstWbBank + (8 * ring_position[lane] + step) % RingBanks;
    end else begin
      bank = (tb_position[lane] + step) % TbBanks;
    end
    addr = addr_of(bank, row_in_set(bank));
    return 1'b1;
  endfunction

  function automatic bit choose_request(int lane, longint offered, output spad_addr_t addr);
    int region;
    int bank;
    int span;
    offer_exact[lane] = 1'b0;
    case (pattern)
      Fill: begin
        if (fill_queue[lane].size() == 0) return 1'b0;
        addr = fill_queue[lane].pop_front();
        return 1'b1;
      end
      Sweep: begin
        offer_exact[lane] = 1'b1;
        return sweep_request(lane, offered, addr);
      end
      Uniform, Boundary, Hot, Stream: begin
        if ($urandom_range(99) >= (DmaLanes[lane] ? dma_pct : offer_pct)) return 1'b0;
        region = pick_region(lane);
        case (pattern)
          Uniform: begin
            bank = region == 0 ? $urandom_range(TbBanks - 1) :
                FirstWbBank + $urandom_range(RingBanks - 1);
            addr = addr_of(bank, row_in_set(bank));
          end
          Boundary: begin
            bank = boundary_banks[region][$urandom_range(boundary_banks[region].size()-1)];
            addr = addr_of(bank, row_in_set(bank));
          end
          Hot: addr = hot_words[region][$urandom_range(hot_words[region].size()-1)];
          default: begin
            span = DmaLanes[lane] ? NumBanks : RingReadLanes[lane] ? RingBanks : TbBanks;
            bank = (RingReadLanes[lane] ? FirstWbBank : 0) + int'(stream_pos[lane] % span);
            addr = addr_of(bank, set_rows[bank>=TbBanks][(stream_pos[lane]/span)%SetRows]);
            stream_pos[lane]++;
          end
        endcase
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  // Diagnosis of a word
  function automatic int unsigned decode(word_t word);
    int unsigned id;
    if ($isunknown(word) || !id_of.exists(word[31:0])) return 0;
    id = id_of[word[31:0]];
    return make_word(id, made[id].addr, made[id].lane) === word ? id : 0;
  endfunction

  function automatic string describe(word_t word);
    int unsigned id = decode(word);
    if ($isunknown(word)) return "an unknown word";
    if (id == 0) return $sformatf("a word of no write (low slice %h)", word[31:0]);
    return $sformatf(
        "write %0d of lane %0d to word %h (bank %0d)",
        id,
        made[id].lane,
        made[id].addr,
        bank_of(
            made[id].addr
        )
    );
  endfunction

  // Answers of reads, each granted two cycles before
  task automatic take_answers();
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      request_t request;
      longint grant;
      word_t seen;
      int unsigned id;
      bit good;
      bit known;
      if (rsp_valid[lane] !== 1'b1) continue;
      if (WriteLanes[lane]) begin
        fail($sformatf("write lane %0d answers a read", lane));
        continue;
      end
      if (resolved[lane] >= stage[lane].size()) begin
        fail($sformatf("lane %0d answers a read it was not asked", lane));
        continue;
      end
      request = stage[lane][resolved[lane]];
      grant = cycle - 2;
      stage[lane][resolved[lane]].grant = grant;
      resolved[lane]++;
      if (grant <= request.taken) begin
        fail($sformatf(
             "lane %0d read of word %h taken in %0d answered %0d cycles later",
             lane,
             request.addr,
             request.taken,
             cycle - request.taken
             ));
      end else if (request.exact) begin
        exact_checks++;
        if (grant != request.taken + 1) begin
          fail($sformatf(
               "lane %0d uncontended read of word %h taken in %0d answered %0d cycles later",
               lane,
               request.addr,
               request.taken,
               cycle - request.taken
               ));
        end
      end

      // Data, by the order of the grants
      seen  = rsp[lane].rdata;
      known = 1'b1;
      if (maybe.exists(request.addr)) begin
        good = 1'b0;
        for (int i = 0; i < maybe[request.addr].size(); i++) begin
          if (maybe[request.addr][i] === seen) good = 1'b1;
        end
        if (good) begin
          word_model[request.addr] = seen;
          maybe.delete(request.addr);
          maybe_reads++;
        end
      end else if (word_model.exists(request.addr)) begin
        good = seen === word_model[request.addr];
      end else begin
        good  = 1'b1;
        known = 1'b0;
        unknown_reads++;
      end
      if (!good) begin
        fail($sformatf(
             "lane %0d read of word %h (bank %0d) taken in %0d, granted in %0d, gave %s, not %s",
             lane,
             request.addr,
             request.bank,
             request.taken,
             grant,
             describe(
                 seen
             ),
             word_model.exists(
                 request.addr
             ) ? describe(
                 word_model[request.addr]
             ) : "a cut write"
             ));
      end

      // The rule clients rely on: a read taken at or after a write's report sees it or later
      id = decode(seen);
      if (id != 0 && made[id].addr == request.addr && made[id].version != 0 &&
          made[id].version < request.floor) begin
        fail($sformatf(
             "lane %0d read of word %h taken in %0d after report %0d gave report %0d",
             lane,
             request.addr,
             request.taken,
             request.floor,
             made[id].version
             ));
      end
      if (good && known) begin
        read_checks++;
        read_seen[lane][request.bank]++;
        if (id != 0) write_seen[made[id].lane][request.bank]++;
        if (request.close) close_reads++;
        if (id != 0 && made[id].grant >= request.taken) late_reads++;
      end
    end
  endtask

  // Reports of writes, each granted the cycle before
  task automatic take_reports();
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      request_t request;
      longint   grant;
      if (wr_done[lane] !== 1'b1) continue;
      if (!WriteLanes[lane]) begin
        fail($sformatf("read lane %0d reports a write", lane));
        continue;
      end
      if (resolved[lane] >= stage[lane].size()) begin
        fail($sformatf("lane %0d reports a write it was not given", lane));
        continue;
      end
      request = stage[lane][resolved[lane]];
      grant = cycle - 1;
      stage[lane][resolved[lane]].grant = grant;
      resolved[lane]++;
      if (grant <= request.taken) begin
        fail($sformatf(
             "lane %0d write of word %h taken in %0d reported %0d cycles later",
             lane,
             request.addr,
             request.taken,
             cycle - request.taken
             ));
      end else if (request.exact) begin
        exact_checks++;
        if (grant != request.taken + 1) begin
          fail($sformatf(
               "lane %0d uncontended write of word %h taken in %0d reported %0d cycles later",
               lane,
               request.addr,
               request.taken,
               cycle - request.taken
               ));
        end
      end
      word_model[request.addr] = request.data;
      maybe.delete(request.addr);
      version[request.addr] = version.exists(request.addr) ? version[request.addr] + 1 : 1;
      reported_at[request.addr] = cycle;
      made[request.id].grant = grant;
      made[request.id].version = version[request.addr];
    end
  endtask

  task automatic take_requests();
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      request_t request;
      if (req_valid[lane] !== 1'b1 || req_ready[lane] !== 1'b1) continue;
      request.write = req[lane].write;
      request.addr = req[lane].addr;
      request.bank = bank_of(req[lane].addr);
      request.data = req[lane].wdata;
      request.id = request.write ? id_of[req[lane].wdata[31:0]] : 0;
      request.taken = cycle;
      request.grant = -1;
      request.floor = version.exists(request.addr) ? version[request.addr] : 0;
      request.close = reported_at.exists(request.addr) && cycle - reported_at[request.addr] < 3;
      request.exact = offer_exact[lane];
      stage[lane].push_back(request);
      taken_count[lane]++;
    end
  endtask

  // Arbitration of cycle c, rebuilt from the grants
  task automatic check_cycle(longint c);
    logic [NumSpadLanes-1:0] want[NumBanks];
    logic [NumSpadLanes-1:0] won [NumBanks];
    foreach (want[bank]) begin
      want[bank] = '0;
      won[bank]  = '0;
    end
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      int   entries = 0;
      logic expected_ready;
      while (stage[lane].size() != 0 && stage[lane][0].grant >= 0 && stage[lane][0].grant < c) begin
        void'(stage[lane].pop_front());
        resolved[lane]--;
      end
      while (entries < stage[lane].size() && stage[lane][entries].taken < c) entries++;

      // Ready is room in a stage of two
      if (entries > 2)
        fail($sformatf("lane %0d holds %0d requests in cycle %0d", lane, entries, c));
      expected_ready = entries < 2;
      if (ready_history[c%HistoryDepth][lane] !== expected_ready) begin
        fail($sformatf(
             "lane %0d ready %b in cycle %0d with %0d requests in its stage",
             lane,
             ready_history[c%HistoryDepth][lane],
             c,
             entries
             ));
      end
      ready_checks++;
      if (entries == 0) continue;

      want[stage[lane][0].bank][lane] = 1'b1;
      if (stage[lane][0].grant == c) won[stage[lane][0].bank][lane] = 1'b1;
      if (wait_taken[lane] != stage[lane][0].taken) begin
        wait_taken[lane]  = stage[lane][0].taken;
        wait_cycles[lane] = 0;
        wait_passed[lane] = '0;
      end
      wait_cycles[lane]++;
      if (wait_cycles[lane] == MaxHeadWait) begin
        fail($sformatf(
             "lane %0d request for word %h waits %0d cycles", lane, stage[lane][0].addr, MaxHeadWait
             ));
      end
    end

    for (int bank = 0; bank < NumBanks; bank++) begin
      int winner;
      if (want[bank] == '0) continue;
      bank_cycles++;
      if ($countones(won[bank]) != 1) begin
        fail(
            $sformatf(
            "bank %0d granted lanes %b of the heads %b in cycle %0d", bank, won[bank], want[bank], c
            ));
        continue;
      end
      if ($countones(want[bank]) > 1) contended_grants++;
      winner = $clog2(won[bank]);

      if (bank >= TbBanks) begin
        // DMA write lanes first, lane 0 before lane 1
        if (want[bank][LaneDmaWrite0] && winner != LaneDmaWrite0) begin
          fail($sformatf(
               "bank %0d gave lane %0d the turn of DMA write lane 0 in cycle %0d", bank, winner, c
               ));
        end else if (!want[bank][LaneDmaWrite0] && want[bank][LaneDmaWrite1] &&
                     winner != LaneDmaWrite1) begin
          fail($sformatf(
               "bank %0d gave lane %0d the turn of DMA write lane 1 in cycle %0d", bank, winner, c
               ));
        end
        if ($countones(want[bank]) > 1 && (want[bank] & DmaLanes) != '0) priority_checks++;
        if ((want[bank] & DmaLanes) == DmaLanes) dma_race_checks++;
      end else begin
        // Round robin: no lane wins a bank twice while another waits for it
        for (int lane = 0; lane < NumSpadLanes; lane++) begin
          if (!want[bank][lane] || lane == winner) continue;
          if (wait_passed[lane][winner]) begin
            fail($sformatf(
                 "bank %0d granted lane %0d twice while lane %0d waited, in cycle %0d",
                 bank,
                 winner,
                 lane,
                 c
                 ));
          end
          wait_passed[lane][winner] = 1'b1;
          fair_checks++;
        end
      end
    end

    // Neighbours across the group boundaries, both granted in one cycle
    for (int pair = 0; pair < NumPairs; pair++) begin
      logic [NumSpadLanes-1:0] low = won[pair_low[pair]];
      logic [NumSpadLanes-1:0] high = won[pair_low[pair]+1];
      if ((low & ~WriteLanes) != '0 && (high & ~WriteLanes) != '0) pair_reads[pair]++;
      if ((low & WriteLanes) != '0 && (high & WriteLanes) != '0) pair_writes[pair]++;
    end
  endtask

  // A reset cuts the writes in flight: each may or may not have reached its word
  task automatic enter_reset();
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      for (int i = resolved[lane]; i < stage[lane].size(); i++) begin
        spad_addr_t addr = stage[lane][i].addr;
        if (!stage[lane][i].write || !word_model.exists(addr)) continue;
        if (!maybe.exists(addr)) maybe[addr].push_back(word_model[addr]);
        maybe[addr].push_back(stage[lane][i].data);
      end
      stage[lane].delete();
      resolved[lane]   = 0;
      wait_taken[lane] = -1;
    end
  endtask

  // Checks on the values of the cycle that ends, then the requests of the next
  always @(posedge clk) begin
    if (!rst_n) begin
      if (req_ready !== '0 || rsp_valid !== '0 || wr_done !== '0) begin
        fail("ready, answer or report high in reset");
      end
      if (!in_reset) enter_reset();
      in_reset = 1'b1;
    end else begin
      if ($isunknown(req_ready) || $isunknown(rsp_valid) || $isunknown(wr_done)) begin
        fail("unknown ready, answer valid or report");
      end
      if (in_reset) begin
        in_reset   = 1'b0;
        check_from = cycle + 1;
        if (req_ready !== '0) fail("a lane is ready in the first cycle after reset");
      end
      ready_history[cycle%HistoryDepth] = req_ready;
      for (int lane = 0; lane < NumSpadLanes; lane++) begin
        if (cycle >= check_from && req_ready[lane] === 1'b0) ready_lows[lane]++;
      end
      take_answers();
      take_reports();
      take_requests();
      if (cycle - Lag >= check_from) check_cycle(cycle - Lag);
    end

    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      spad_addr_t addr;
      if (!rst_n) begin
        req_valid[lane] <= 1'b0;
      end else if (!req_valid[lane] || req_ready[lane]) begin
        if (choose_request(lane, cycle + 1, addr)) begin
          spad_req_t next;
          next.write = WriteLanes[lane];
          next.addr  = addr;
          next.wdata = '0;
          if (WriteLanes[lane]) begin
            next.wdata = make_word(next_id, addr, lane);
            made[next_id] = '{lane: lane, addr: addr, grant: -1, version: 0};
            id_of[next.wdata[31:0]] = next_id;
            next_id++;
          end
          req[lane] <= next;
          req_valid[lane] <= 1'b1;
        end else begin
          req[lane] <= 'x;
          req_valid[lane] <= 1'b0;
        end
      end
    end
    cycle++;
  end

  // Phases, changed between clock edges
  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic int open_requests();
    int count = 0;
    for (int lane = 0; lane < NumSpadLanes; lane++) count += stage[lane].size() - resolved[lane];
    return count + $countones(req_valid);
  endfunction

  task automatic drain();
    int waited = 0;
    pattern = Idle;
    while (open_requests() != 0 && waited < 1000) begin
      run(1);
      waited++;
    end
    if (open_requests() != 0)
      fail($sformatf("%0d requests still open after the drain", open_requests()));
    run(Lag + 2);
  endtask

  task automatic sweep(int unsigned percent);
    sweep_pct = percent;
    sweep_start = cycle + 1;
    pattern = Sweep;
    run(SweepRounds * RoundCycles + 2);
    drain();
  endtask

  task automatic traffic(pattern_e next, int unsigned percent, int unsigned dma_percent,
                         int cycles);
    offer_pct = percent;
    dma_pct   = dma_percent;
    pattern   = next;
    run(cycles);
  endtask

  task automatic reset_in_traffic(pattern_e next, int lead, int length);
    traffic(next, 70, 40, lead);
    rst_n = 1'b0;
    run(length);
    rst_n = 1'b1;
    run(1500);
    drain();
  endtask

  task automatic build_tables();
    int count = 0;
    int ring_count = 0;
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      tb_position[lane] = -1;
      ring_position[lane] = -1;
      wait_taken[lane] = -1;
    end
    tb_position[LaneDmaWrite0] = 0;
    tb_position[LaneDmaWrite1] = 1;
    count = 2;
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      if (!RingReadLanes[lane] && !DmaLanes[lane]) tb_position[lane] = count++;
      if (WriteLanes[lane]) tb_writers.push_back(lane);
    end
    ring_position[LaneDmaWrite0] = 0;
    ring_position[LaneDmaWrite1] = 1;
    ring_count = 2;
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      if (RingReadLanes[lane]) ring_position[lane] = ring_count++;
    end

    // Rows: both ends, one row per row bit, so that a lost or stuck bit folds two rows of the
    // set together, and random rows of the seed
    for (int region = 0; region < 2; region++) begin
      int top = region == 0 ? TbRows - 1 : RingRows - 1;
      int count = 2;
      set_rows[region][0] = 0;
      set_rows[region][1] = top;
      for (int bit_index = 0; (1 << bit_index) < top; bit_index++) begin
        set_rows[region][count++] = 1 << bit_index;
      end
      for (int i = count; i < SetRows; i++) begin
        bit fresh;
        do begin
          set_rows[region][i] = $urandom_range(top);
          fresh = 1'b1;
          for (int j = 0; j < i; j++) if (set_rows[region][j] == set_rows[region][i]) fresh = 1'b0;
        end while (!fresh);
      end
    end

    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int i = 0; i < SetRows; i++) begin
        spad_addr_t addr = addr_of(bank, set_rows[bank>=TbBanks][i]);
        if (bank_of(addr) != bank || addr >= SpadEnd) begin
          fail($sformatf("testbench address map: word %h is not in bank %0d", addr, bank));
        end
        if (bank < TbBanks) fill_queue[tb_writers[(bank+i)%tb_writers.size()]].push_back(addr);
        else fill_queue[(bank+i)%2==0?LaneDmaWrite0 : LaneDmaWrite1].push_back(addr);
      end
    end

    foreach (pair_low[pair]) begin
      for (int side = 0; side < 2; side++) begin
        int bank = pair_low[pair] + side;
        boundary_banks[bank>=TbBanks].push_back(bank);
      end
    end
    for (int i = 0; i < 3; i++) begin
      int tb_bank = i == 2 ? 31 : 7 + i;
      int ring_bank = i == 2 ? FirstKvbBank + 8 : FirstWbBank + 15 + i;
      for (int row = 0; row < 2; row++) begin
        hot_words[0].push_back(addr_of(tb_bank, set_rows[0][row]));
        hot_words[1].push_back(addr_of(ring_bank, set_rows[1][row]));
      end
    end
    for (int lane = 0; lane < NumSpadLanes; lane++) stream_pos[lane] = $urandom_range(4095);
  endtask

  task automatic final_checks();
    int read_pairs = 0, write_pairs = 0;
    int unsigned read_least = '1, write_least = '1;
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (!reaches(lane, bank)) continue;
        if (WriteLanes[lane]) begin
          write_pairs++;
          if (write_seen[lane][bank] < write_least) write_least = write_seen[lane][bank];
        end else begin
          read_pairs++;
          if (read_seen[lane][bank] < read_least) read_least = read_seen[lane][bank];
        end
      end
    end
    $display("%0d pairs of a read lane and a bank, each read %0d times or more", read_pairs,
             read_least);
    $display("%0d pairs of a write lane and a bank, each read back %0d times or more", write_pairs,
             write_least);
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      if (taken_count[lane] == 0) fail($sformatf("lane %0d never took a request", lane));
      if (ready_lows[lane] == 0) fail($sformatf("lane %0d was never held off", lane));
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (!reaches(lane, bank)) continue;
        if (!WriteLanes[lane] && read_seen[lane][bank] == 0) begin
          fail($sformatf("lane %0d read no checked word of bank %0d", lane, bank));
        end
        if (WriteLanes[lane] && write_seen[lane][bank] == 0) begin
          fail($sformatf("no word that lane %0d wrote into bank %0d was read back", lane, bank));
        end
      end
    end
    foreach (pair_low[pair]) begin
      if (pair_reads[pair] == 0 || pair_writes[pair] == 0) begin
        fail($sformatf(
             "banks %0d and %0d were never read (%0d) and written (%0d) in one cycle",
             pair_low[pair],
             pair_low[pair] + 1,
             pair_reads[pair],
             pair_writes[pair]
             ));
      end
    end
    if (exact_checks == 0 || contended_grants == 0 || fair_checks == 0 || priority_checks == 0 ||
        dma_race_checks == 0 || close_reads == 0 || late_reads == 0 || maybe_reads == 0) begin
      fail("a check never ran");
    end
    if (unknown_reads != 0) fail($sformatf("%0d reads of words never written", unknown_reads));
  endtask

  initial begin
    build_tables();
    #0.5 rst_n = 1'b0;
    run(5);
    rst_n = 1'b1;
    run(3);

    // Every word of the set once, from the DMA write lanes into every region
    pattern = Fill;
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      while (fill_queue[lane].size() != 0) run(1);
    end
    drain();

    // Each lane on a bank of its own, full rate and with gaps
    sweep(100);
    sweep(50);

    // Contended traffic
    traffic(Uniform, 30, 30, 4000);
    traffic(Uniform, 70, 70, 4000);
    traffic(Uniform, 100, 100, 3000);
    drain();
    traffic(Boundary, 60, 40, 4000);
    traffic(Boundary, 100, 60, 3000);
    drain();
    traffic(Hot, 50, 30, 4000);
    traffic(Hot, 100, 40, 2000);
    drain();
    traffic(Stream, 80, 80, 4000);
    traffic(Stream, 100, 100, 3000);
    drain();

    // Reset in mid-traffic, on the held words afterwards
    reset_in_traffic(Hot, 700 + $urandom_range(300), 1);
    reset_in_traffic(Boundary, 500 + $urandom_range(500), 3);
    reset_in_traffic(Uniform, 300 + $urandom_range(700), 2);
    traffic(Hot, 60, 30, 3000);
    drain();
    sweep(80);

    final_checks();
    $display("%0d cycles, %0d reads checked, %0d exact latencies", cycle, read_checks,
             exact_checks);
    $display("%0d reads right after a report, %0d of a write granted after the read was taken",
             close_reads, late_reads);
    $display("%0d reads of a word a reset left open", maybe_reads);
    $display("%0d ready checks, %0d bank cycles, %0d contended, %0d round-robin, %0d DMA first",
             ready_checks, bank_cycles, contended_grants, fair_checks, priority_checks);
    if (errors == 0) $display("PASS tb_fn_spad_xbar");
    else $display("FAIL tb_fn_spad_xbar: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_fn_spad_xbar: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

endmodule
