// Host bus-functional model on the AXI4-Lite register port
package fn_host_pkg;
  import fn_axi_pkg::*;

  // Drain checks. A monitor bound into the scheduler posts each END and squash done of a context
  // here, and the host reads that context's CTX_STATUS at once (see watch_drain). A context
  // whose queues were written since its last event is marked queued, because a read after that
  // may legitimately show the next step's work.
  typedef struct {
    int ctx;
    bit squash;
    longint unsigned cycle;
    int unsigned seq;
  } drain_event_t;

  drain_event_t drain_events[$];
  int unsigned drain_seq[2] = '{0, 0};
  bit drain_queued[2] = '{1'b0, 1'b0};
  int unsigned drain_posted = 0;
  int unsigned drain_merged = 0;
  int unsigned drain_judged = 0;
  int unsigned drain_late = 0;
  int unsigned drain_failed = 0;

  // A context's new event merges with one of its events still waiting for the host's read
  function automatic void post_drain_event(int ctx, bit squash, longint unsigned cycle);
    drain_seq[ctx]++;
    drain_queued[ctx] = 1'b0;
    drain_posted++;
    foreach (drain_events[i]) begin
      if (drain_events[i].ctx == ctx) begin
        drain_events[i].squash |= squash;
        drain_events[i].cycle = cycle;
        drain_events[i].seq   = drain_seq[ctx];
        drain_merged++;
        return;
      end
    end
    drain_events.push_back('{ctx: ctx, squash: squash, cycle: cycle, seq: drain_seq[ctx]});
  endfunction

  function automatic void drain_report();
    $display(
        "drain: %0d END and squash done events (%0d merged), %0d CTX_STATUS reads judged, %0d late, %0d failed",
        drain_posted, drain_merged, drain_judged, drain_late, drain_failed);
  endfunction

  class fn_host_bfm;
    virtual fn_lite_if vif;
    string name;
    int errors = 0;
    int timeout_cycles = 2000;
    int ready_stall_pct = 30;
    int accesses = 0;

    // One access at a time: the drain reads of watch_drain go ahead of the next access
    bit bus_busy = 1'b0;
    bit drain_waiting = 1'b0;
    logic [LiteAddrW-1:0] ctx_status_addr[2] = '{12'h284, 12'h484};

    function new(virtual fn_lite_if vif, string name = "host");
      this.vif  = vif;
      this.name = name;
    endfunction

    function void fail(string what);
      errors++;
      $error("%s: %s", name, what);
    endfunction

    task idle();
      vif.req <= '0;
      bus_busy = 1'b0;
    endtask

    // Holds the register port for an access. Testbench code that drives the port itself while
    // runs go on takes it too.
    task lock();
      while (bus_busy || drain_waiting) @(posedge vif.clk);
      bus_busy = 1'b1;
    endtask

    function void unlock();
      bus_busy = 1'b0;
    endfunction

    // Random wait before the response ready, so the port sees backpressure
    task stall();
      while ($urandom_range(99) < ready_stall_pct) @(posedge vif.clk);
    endtask

    task write(logic [LiteAddrW-1:0] addr, logic [31:0] data, output resp_e resp,
               input logic [3:0] strb = 4'hF);
      lock();
      write_port(addr, data, resp, strb);
      unlock();
    endtask

    task read(logic [LiteAddrW-1:0] addr, output logic [31:0] data, output resp_e resp);
      lock();
      read_port(addr, data, resp);
      unlock();
    endtask

    task write_port(logic [LiteAddrW-1:0] addr, logic [31:0] data, output resp_e resp,
                    input logic [3:0] strb = 4'hF);
      bit aw_done = 1'b0;
      bit w_done = 1'b0;
      int waited = 0;
      accesses++;
      vif.req.aw.addr  <= addr;
      vif.req.aw.prot  <= '0;
      vif.req.aw_valid <= 1'b1;
      vif.req.w.data   <= data;
      vif.req.w.strb   <= strb;
      vif.req.w_valid  <= 1'b1;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (vif.req.aw_valid && vif.rsp.aw_ready) begin
          aw_done = 1'b1;
          vif.req.aw_valid <= 1'b0;
        end
        if (vif.req.w_valid && vif.rsp.w_ready) begin
          w_done = 1'b1;
          vif.req.w_valid <= 1'b0;
        end
        if (++waited > timeout_cycles) begin
          fail($sformatf("write 0x%03h not accepted", addr));
          idle();
          resp = RespSlverr;
          return;
        end
      end
      stall();
      vif.req.b_ready <= 1'b1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (++waited > timeout_cycles) begin
          fail($sformatf("write 0x%03h has no response", addr));
          vif.req.b_ready <= 1'b0;
          resp = RespSlverr;
          return;
        end
      end while (!vif.rsp.b_valid);
      resp = vif.rsp.b_resp;
      vif.req.b_ready <= 1'b0;
    endtask

    task read_port(logic [LiteAddrW-1:0] addr, output logic [31:0] data, output resp_e resp);
      int waited = 0;
      accesses++;
      vif.req.ar.addr  <= addr;
      vif.req.ar.prot  <= '0;
      vif.req.ar_valid <= 1'b1;
      do begin
        @(posedge vif.clk);
        if (++waited > timeout_cycles) begin
          fail($sformatf("read 0x%03h not accepted", addr));
          vif.req.ar_valid <= 1'b0;
          data = 'x;
          resp = RespSlverr;
          return;
        end
      end while (!vif.rsp.ar_ready);
      vif.req.ar_valid <= 1'b0;
      stall();
      vif.req.r_ready <= 1'b1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (++waited > timeout_cycles) begin
          fail($sformatf("read 0x%03h has no response", addr));
          vif.req.r_ready <= 1'b0;
          data = 'x;
          resp = RespSlverr;
          return;
        end
      end while (!vif.rsp.r_valid);
      data = vif.rsp.r.data;
      resp = vif.rsp.r.resp;
      vif.req.r_ready <= 1'b0;
    endtask

    // Checked accesses

    task write_expect(logic [LiteAddrW-1:0] addr, logic [31:0] data, resp_e expected = RespOkay,
                      logic [3:0] strb = 4'hF, string what = "");
      resp_e resp;
      write(addr, data, resp, strb);
      if (resp != expected) begin
        fail($sformatf(
             "write 0x%08h to 0x%03h (strobe %b) %s: response %s, expected %s",
             data,
             addr,
             strb,
             what,
             resp.name(),
             expected.name()
             ));
      end
    endtask

    task read_expect(logic [LiteAddrW-1:0] addr, logic [31:0] expected,
                     logic [31:0] mask = 32'hFFFF_FFFF, resp_e expected_resp = RespOkay,
                     string what = "");
      logic [31:0] data;
      resp_e resp;
      read(addr, data, resp);
      if (resp != expected_resp) begin
        fail($sformatf(
             "read 0x%03h %s: response %s, expected %s",
             addr,
             what,
             resp.name(),
             expected_resp.name()
             ));
      end else if (expected_resp == RespOkay && ((data ^ expected) & mask) != 0) begin
        fail($sformatf(
             "read 0x%03h %s: 0x%08h, expected 0x%08h under mask 0x%08h",
             addr,
             what,
             data,
             expected,
             mask
             ));
      end
    endtask

    task read_value(logic [LiteAddrW-1:0] addr, output logic [31:0] data);
      resp_e resp;
      read(addr, data, resp);
      if (resp != RespOkay) fail($sformatf("read 0x%03h: response %s", addr, resp.name()));
    endtask

    task write_ok(logic [LiteAddrW-1:0] addr, logic [31:0] data);
      write_expect(addr, data);
    endtask

    // Polls until (value & mask) == expected; returns 0 on time-out
    task poll(logic [LiteAddrW-1:0] addr, logic [31:0] mask, logic [31:0] expected, int max_cycles,
              output bit met);
      logic [31:0] data;
      int start = 0;
      met = 1'b0;
      while (start < max_cycles) begin
        read_value(addr, data);
        if ((data & mask) == expected) begin
          met = 1'b1;
          return;
        end
        repeat (16) @(posedge vif.clk);
        start += 24;
      end
    endtask

    // Reads CTX_STATUS of a context after each of its END and squash done events, ahead of any
    // other access, and fails when bits 22:18 are not all set: a counter non-zero or a queue
    // holding work. A read is judged unless the context's next step had written a queue, or the
    // context had a newer event, by the cycle after the read was taken, which the queued flag
    // and the event number tell.
    task watch_drain();
      forever begin
        drain_event_t event_;
        logic [31:0] data;
        resp_e resp;
        bit late;
        int waited = 0;
        while (drain_events.size() == 0) @(posedge vif.clk);
        drain_waiting = 1'b1;
        while (bus_busy) @(posedge vif.clk);
        drain_waiting = 1'b0;
        if (drain_events.size() == 0) continue;
        bus_busy = 1'b1;
        event_   = drain_events.pop_front();
        accesses++;
        vif.req.ar.addr  <= ctx_status_addr[event_.ctx];
        vif.req.ar.prot  <= '0;
        vif.req.ar_valid <= 1'b1;
        do begin
          @(posedge vif.clk);
          waited++;
        end while (!vif.rsp.ar_ready && waited < timeout_cycles && vif.rst_n === 1'b1);
        vif.req.ar_valid <= 1'b0;
        vif.req.r_ready  <= 1'b1;
        @(posedge vif.clk);
        late = drain_queued[event_.ctx] || drain_seq[event_.ctx] != event_.seq;
        while (!vif.rsp.r_valid && waited < timeout_cycles && vif.rst_n === 1'b1) begin
          @(posedge vif.clk);
          waited++;
        end
        data = vif.rsp.r.data;
        resp = vif.rsp.r.resp;
        vif.req.r_ready <= 1'b0;
        bus_busy = 1'b0;
        if (vif.rst_n !== 1'b1) continue;
        if (waited >= timeout_cycles || resp != RespOkay) begin
          drain_failed++;
          fail($sformatf("CTX_STATUS read of context %0d not answered or refused", event_.ctx));
        end else if (late) begin
          drain_late++;
        end else if (data[22:18] != 5'h1F) begin
          drain_failed++;
          fail($sformatf(
               "context %0d CTX_STATUS 0x%08h after the %s of cycle %0d: drained %0b, queues empty %b",
               event_.ctx,
               data,
               event_.squash ? "squash done" : "END",
               event_.cycle,
               data[18],
               data[22:19]
               ));
        end else begin
          drain_judged++;
        end
      end
    endtask

    // Waits for the interrupt, reads IRQ_STATUS and clears what it saw
    task service_irq(logic [LiteAddrW-1:0] status_addr, int max_cycles, output logic [31:0] seen,
                     output bit raised);
      int waited = 0;
      raised = 1'b0;
      seen   = '0;
      while (vif.irq !== 1'b1) begin
        @(posedge vif.clk);
        if (++waited > max_cycles) return;
      end
      raised = 1'b1;
      read_value(status_addr, seen);
      write_ok(status_addr, seen);
    endtask
  endclass

endpackage
