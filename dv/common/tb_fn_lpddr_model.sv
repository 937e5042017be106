// Self-check of the LPDDR and NMS models with simple AXI managers
`timescale 1ns / 1ps

module tb_fn_lpddr_model;
  import fn_axi_pkg::*;

  localparam int unsigned Writes = 200;
  localparam int unsigned Reads = 400;
  localparam int unsigned NmsReads = 200;
  localparam int unsigned WatchdogCycles = 400000;
  localparam addr_t Region = 40'h00_8000_0000;
  localparam int unsigned RegionWords = 2048;
  localparam addr_t ErrorLo = 40'h00_9000_0000;
  localparam addr_t NmsBase = 40'h00_0010_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #1.3 clk = ~clk;

  lp_rd_req_t rd_req [2];
  lp_rd_rsp_t rd_rsp [2];
  lp_wr_req_t wr_req;
  lp_wr_rsp_t wr_rsp;
  nm_rd_req_t nm_req;
  nm_rd_rsp_t nm_rsp;

  fn_lpddr_model #(
      .MeanLatency  (60),
      .LatencySpread(30),
      .RefreshPeriod(700),
      .RefreshCycles(40)
  ) u_lpddr (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd0_req_i(rd_req[0]),
      .rd0_rsp_o(rd_rsp[0]),
      .rd1_req_i(rd_req[1]),
      .rd1_rsp_o(rd_rsp[1]),
      .wr_req_i (wr_req),
      .wr_rsp_o (wr_rsp)
  );

  fn_nms_model u_nms (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .rd_req_i(nm_req),
      .rd_rsp_o(nm_rsp)
  );

  // Shadow of the region, one byte an entry
  logic [7:0] shadow[addr_t];
  logic [255:0] expected_read[2][lp_id_t][$];
  resp_e expected_resp[2][lp_id_t];
  longint issued_at[2][lp_id_t];
  int reads_done[2];
  int short_latency = 0;
  int slverr_seen = 0;
  int b_pending = 0;
  int b_okay = 0;
  int b_slverr = 0;

  function automatic logic [255:0] shadow_word(addr_t addr);
    logic [255:0] word;
    for (int b = 0; b < 32; b++) begin
      word[b*8+:8] = shadow.exists(addr + b) ? shadow[addr+b] : u_lpddr.read_byte(addr + b);
    end
    return word;
  endfunction

  longint cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_fn_lpddr_model: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // Write manager: AW then W, B collected apart
  task automatic write_burst(addr_t addr, int beats, lp_id_t id, bit expect_error);
    logic [255:0] data;
    logic [ 31:0] strb;
    wr_req.aw = '0;
    wr_req.aw.id = id;
    wr_req.aw.addr = addr;
    wr_req.aw.len = 8'(beats - 1);
    wr_req.aw.size = 3'd5;
    wr_req.aw.burst = BurstIncr;
    wr_req.aw.cache = 4'b0011;
    wr_req.aw_valid = 1'b1;
    do @(posedge clk); while (!wr_rsp.aw_ready);
    @(negedge clk);
    wr_req.aw_valid = 1'b0;
    for (int beat = 0; beat < beats; beat++) begin
      for (int i = 0; i < 8; i++) data[i*32+:32] = $urandom;
      strb = (beat == 0) ? $urandom : 32'hFFFF_FFFF;
      wr_req.w.data = data;
      wr_req.w.strb = strb;
      wr_req.w.last = (beat == beats - 1);
      wr_req.w_valid = 1'b1;
      do @(posedge clk); while (!wr_rsp.w_ready);
      @(negedge clk);
      if (!expect_error) begin
        for (int b = 0; b < 32; b++) begin
          if (strb[b]) shadow[addr+beat*32+b] = data[b*8+:8];
        end
      end
    end
    wr_req.w_valid = 1'b0;
    b_pending++;
  endtask

  always @(posedge clk) begin
    if (rst_n && wr_rsp.b_valid && wr_req.b_ready) begin
      b_pending--;
      if (wr_rsp.b.resp == RespOkay) b_okay++;
      else b_slverr++;
    end
  end

  // Read manager of one port
  task automatic read_burst(int port, addr_t addr, int beats, lp_id_t id, resp_e resp);
    for (int beat = 0; beat < beats; beat++) begin
      expected_read[port][id].push_back(shadow_word(addr + beat * 32));
    end
    expected_resp[port][id] = resp;
    rd_req[port].ar = '0;
    rd_req[port].ar.id = id;
    rd_req[port].ar.addr = addr;
    rd_req[port].ar.len = 8'(beats - 1);
    rd_req[port].ar.size = 3'd5;
    rd_req[port].ar.burst = BurstIncr;
    rd_req[port].ar.cache = 4'b0011;
    rd_req[port].ar_valid = 1'b1;
    do @(posedge clk); while (!rd_rsp[port].ar_ready);
    issued_at[port][id] = cycle;
    @(negedge clk);
    rd_req[port].ar_valid = 1'b0;
  endtask

  for (genvar port = 0; port < 2; port++) begin : g_collect
    always @(posedge clk) begin
      if (rst_n && rd_rsp[port].r_valid && rd_req[port].r_ready) begin
        automatic lp_id_t id = rd_rsp[port].r.id;
        if (!expected_read[port].exists(id) || expected_read[port][id].size() == 0) begin
          $error("port %0d: beat for idle ID 0x%0h", port, id);
          errors++;
        end else begin
          if (expected_read[port][id].size() > 0 && cycle - issued_at[port][id] < 30) begin
            short_latency++;
          end
          if (rd_rsp[port].r.data !== expected_read[port][id][0]) begin
            $error("port %0d ID 0x%0h: data %h, expected %h", port, id, rd_rsp[port].r.data,
                   expected_read[port][id][0]);
            errors++;
          end
          if (rd_rsp[port].r.resp != expected_resp[port][id]) begin
            $error("port %0d ID 0x%0h: resp %0d, expected %0d", port, id, rd_rsp[port].r.resp,
                   expected_resp[port][id]);
            errors++;
          end
          if (rd_rsp[port].r.resp == RespSlverr) slverr_seen++;
          if (rd_rsp[port].r.last !== (expected_read[port][id].size() == 1)) begin
            $error("port %0d ID 0x%0h: RLAST wrong", port, id);
            errors++;
          end
          void'(expected_read[port][id].pop_front());
          if (expected_read[port][id].size() == 0) reads_done[port]++;
        end
      end
    end
    always @(negedge clk) rd_req[port].r_ready <= rst_n && ($urandom_range(9) != 0);
  end
  always @(negedge clk) wr_req.b_ready <= rst_n && ($urandom_range(9) != 0);

  // NMS reader
  logic [511:0] nms_expected[logic [4:0]][$];
  resp_e nms_resp[logic [4:0]];
  longint nms_last_beat[logic [4:0]];
  int nms_done = 0;
  always @(negedge clk) nm_req.r_ready <= rst_n && ($urandom_range(7) != 0);
  always @(posedge clk) begin
    if (rst_n && nm_rsp.r_valid && nm_req.r_ready) begin
      automatic logic [4:0] id = nm_rsp.r.id;
      if (!nms_expected.exists(id) || nms_expected[id].size() == 0) begin
        $error("NMS: beat for idle ID 0x%0h", id);
        errors++;
      end else begin
        if (nm_rsp.r.data !== nms_expected[id][0] || nm_rsp.r.resp != (nms_resp.exists(
                id
            ) ? nms_resp[id] : RespOkay)) begin
          $error("NMS ID 0x%0h: data or resp %s wrong", id, nm_rsp.r.resp.name());
          errors++;
        end
        nms_last_beat[id] = cycle;
        void'(nms_expected[id].pop_front());
        if (nms_expected[id].size() == 0) nms_done++;
      end
    end
  end

  task automatic nms_burst(logic [4:0] id, addr_t addr, int beats, resp_e resp);
    wait (!nms_expected.exists(id) || nms_expected[id].size() == 0);
    for (int beat = 0; beat < beats; beat++) begin
      nms_expected[id].push_back(u_nms.read_word(addr + beat * 64));
    end
    nms_resp[id] = resp;
    nm_req.ar = '0;
    nm_req.ar.id = id;
    nm_req.ar.addr = addr;
    nm_req.ar.len = 8'(beats - 1);
    nm_req.ar.size = 3'd6;
    nm_req.ar.burst = BurstIncr;
    nm_req.ar.cache = 4'b0011;
    nm_req.ar_valid = 1'b1;
    do @(posedge clk); while (!nm_rsp.ar_ready);
    @(negedge clk);
    nm_req.ar_valid = 1'b0;
  endtask

  // Per-burst errors, held bursts and held ranges of the NMS model
  task automatic nms_directed();
    longint unsigned released;
    int done_before;

    // The second and third of four bursts fail
    u_nms.fail_next_bursts(RespDecerr, 2, 1);
    for (int i = 0; i < 4; i++) begin
      nms_burst(5'(i), NmsBase + i * 1024, 4, (i == 1 || i == 2) ? RespDecerr : RespOkay);
    end
    wait (nms_done == NmsReads + 4);
    if (u_nms.rules.error_log.size() != 2 || u_nms.rules.error_log[0].addr != NmsBase + 1024) begin
      $error("NMS error log holds %0d bursts", u_nms.rules.error_log.size());
      errors++;
    end

    // A held burst returns nothing until it is released, while others pass it
    u_nms.hold_next_bursts(1);
    nms_burst(5'd7, NmsBase + 'h2000, 2, RespOkay);
    nms_burst(5'd8, NmsBase + 'h2400, 2, RespOkay);
    repeat (3 * u_nms.latency_max) @(negedge clk);
    if (nms_expected[5'd7].size() != 2 || nms_expected[5'd8].size() != 0) begin
      $error("NMS hold: %0d beats of the held burst left, %0d of the other",
             nms_expected[5'd7].size(), nms_expected[5'd8].size());
      errors++;
    end
    released = cycle;
    u_nms.release_held();
    wait (nms_expected[5'd7].size() == 0);
    if (nms_last_beat[5'd7] <= released) begin
      $error("NMS hold: burst returned before its release");
      errors++;
    end

    // A held range
    done_before = nms_done;
    u_nms.add_hold_range(NmsBase + 'h3000, NmsBase + 'h3040);
    nms_burst(5'd9, NmsBase + 'h3000, 1, RespOkay);
    nms_burst(5'd10, NmsBase + 'h3040, 1, RespOkay);
    repeat (3 * u_nms.latency_max) @(negedge clk);
    if (nms_done != done_before + 1 || nms_expected[5'd9].size() != 1) begin
      $error("NMS hold range: %0d bursts done, expected 1", nms_done - done_before);
      errors++;
    end
    u_nms.release_hold_range(NmsBase + 'h3000, NmsBase + 'h3040);
    wait (nms_done == done_before + 2);
  endtask

  initial begin
    int issued[2];
    rd_req[0] = '0;
    rd_req[1] = '0;
    wr_req = '0;
    nm_req = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Preload and writes
    for (int w = 0; w < 64; w++) begin
      u_lpddr.write_word(Region + w * 32, {8{32'h1234_0000 + w}});
    end
    for (int i = 0; i < Writes; i++) begin
      automatic int beats = $urandom_range(16, 1);
      automatic int first = $urandom_range(RegionWords - 16);
      automatic addr_t addr = Region + first * 32;
      if (((addr & 12'hFFF) + beats * 32) > 4096) beats = (4096 - (addr & 12'hFFF)) / 32;
      write_burst(addr, beats, lp_id_t'(i % 16), 1'b0);
      wait (b_pending < 12);
    end
    wait (b_pending == 0);
    u_lpddr.add_error_range(ErrorLo, ErrorLo + 4096, RespSlverr, 1'b1, 1'b1, 0);
    write_burst(ErrorLo, 4, lp_id_t'(5), 1'b1);
    wait (b_pending == 0);
    if (b_okay != Writes || b_slverr != 1) begin
      $error("B responses: %0d OKAY, %0d SLVERR", b_okay, b_slverr);
      errors++;
    end

    // Reads on both ports, IDs recycled once idle
    fork
      for (int port = 0; port < 2; port++) begin
        automatic int p = port;
        fork
          for (int i = 0; i < Reads / 2; i++) begin
            automatic lp_id_t id = lp_id_t'({1'b0, 2'd0, 4'(i % 16)});
            automatic int beats = $urandom_range(16, 1);
            automatic int first = $urandom_range(RegionWords - 16);
            automatic addr_t addr = Region + first * 32;
            automatic bit error_read = ($urandom_range(19) == 0);
            if (((addr & 12'hFFF) + beats * 32) > 4096) beats = (4096 - (addr & 12'hFFF)) / 32;
            if (error_read) addr = ErrorLo + 32 * $urandom_range(10);
            wait (!expected_read[p].exists(id) || expected_read[p][id].size() == 0);
            read_burst(p, addr, beats, id, error_read ? RespSlverr : RespOkay);
          end
        join_none
      end
      for (int i = 0; i < NmsReads; i++) begin
        automatic logic [4:0] id = 5'(i % 16);
        automatic addr_t addr = NmsBase + 64 * $urandom_range(255);
        automatic int beats = $urandom_range(16, 1);
        if (((addr & 12'hFFF) + beats * 64) > 4096) beats = (4096 - (addr & 12'hFFF)) / 64;
        wait (!nms_expected.exists(id) || nms_expected[id].size() == 0);
        for (int beat = 0; beat < beats; beat++) begin
          nms_expected[id].push_back(u_nms.read_word(addr + beat * 64));
        end
        nm_req.ar = '0;
        nm_req.ar.id = id;
        nm_req.ar.addr = addr;
        nm_req.ar.len = 8'(beats - 1);
        nm_req.ar.size = 3'd6;
        nm_req.ar.burst = BurstIncr;
        nm_req.ar.cache = 4'b0011;
        nm_req.ar_valid = 1'b1;
        do @(posedge clk); while (!nm_rsp.ar_ready);
        @(negedge clk);
        nm_req.ar_valid = 1'b0;
      end
    join
    wait (reads_done[0] + reads_done[1] == Reads && nms_done == NmsReads);
    nms_directed();

    // Write applied only at B when asked
    u_lpddr.write_at_b = 1'b1;
    u_lpddr.bp_b_pct   = 100;
    write_burst(Region, 1, lp_id_t'(1), 1'b0);
    repeat (200) @(negedge clk);
    if (u_lpddr.read_word(Region) === shadow_word(Region)) begin
      $error("write with write_at_b applied before its B response");
      errors++;
    end
    u_lpddr.bp_b_pct = 0;
    wait (b_pending == 0);
    @(negedge clk);
    if (u_lpddr.read_word(Region) !== shadow_word(Region)) begin
      $error("write with write_at_b not applied after its B response");
      errors++;
    end

    if (slverr_seen == 0) begin
      $error("no SLVERR read beat seen");
      errors++;
    end
    if (short_latency != 0) begin
      $error("%0d beats returned under the minimum latency", short_latency);
      errors++;
    end
    errors += u_lpddr.protocol_errors + u_nms.protocol_errors;
    u_lpddr.report();
    u_nms.report();
    if (errors == 0) $display("PASS tb_fn_lpddr_model");
    else $display("FAIL tb_fn_lpddr_model: %0d errors", errors);
    $finish;
  end

endmodule
