// Host bus-functional model on the AXI4-Lite register port
package fn_host_pkg;
  import fn_axi_pkg::*;

  class fn_host_bfm;
    virtual fn_lite_if vif;
    string name;
    int errors = 0;
    int timeout_cycles = 2000;
    int ready_stall_pct = 30;
    int accesses = 0;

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
    endtask

    // Random wait before the response ready, so the port sees backpressure
    task stall();
      while ($urandom_range(99) < ready_stall_pct) @(posedge vif.clk);
    endtask

    task write(logic [LiteAddrW-1:0] addr, logic [31:0] data, output resp_e resp,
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

    task read(logic [LiteAddrW-1:0] addr, output logic [31:0] data, output resp_e resp);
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
