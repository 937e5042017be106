// Program banks of both contexts and their background loads. Each context has two banks of 512
// words of two instructions, and a load fills the bank that the next launch will not run, which
// becomes the running one at the first launch that is not held after the load has completed
// without error. Fetch reads only the running bank, so a load and a fetch never meet on one RAM.

`include "fn_assert.svh"

module fn_sched_banks
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       [NumCtx-1:0] prog_load_valid_i,
    output logic       [NumCtx-1:0] prog_load_ready_o,
    input  prog_load_t [NumCtx-1:0] prog_load_i,
    output logic       [NumCtx-1:0] prog_load_done_o,
    output logic       [NumCtx-1:0] prog_load_error_o,

    output logic         prog_rd_valid_o,
    input  logic         prog_rd_ready_i,
    output prog_rd_req_t prog_rd_o,
    input  logic         prog_data_valid_i,
    input  prog_data_t   prog_data_i,

    input  logic [NumCtx-1:0]               launch_i,
    input  logic [NumCtx-1:0]               hold_i,
    output logic [NumCtx-1:0]               bank_switch_o,
    output logic [NumCtx-1:0]               bank_valid_o,
    output logic [NumCtx-1:0]               active_bank_o,
    output logic [NumCtx-1:0][ProgLenW-1:0] active_length_o,

    input  logic  [NumCtx-1:0]                    fetch_request_i,
    input  logic  [NumCtx-1:0][ProgWordAddrW-1:0] fetch_address_i,
    output word_t [NumCtx-1:0]                    fetch_data_o
);

  localparam int unsigned NumBanks = 2;

  logic [NumCtx-1:0] active_d, active_q;
  logic [NumCtx-1:0][NumBanks-1:0] valid_d, valid_q;
  logic [NumCtx-1:0][NumBanks-1:0][ProgLenW-1:0] length_d, length_q;
  logic [NumCtx-1:0] loading_d, loading_q;
  logic [NumCtx-1:0] load_bank_d, load_bank_q;
  logic [NumCtx-1:0] switch_pending_d, switch_pending_q;
  logic [NumCtx-1:0] switch_bank_d, switch_bank_q;
  logic [NumCtx-1:0] request_pending_d, request_pending_q;
  ext_addr_t [NumCtx-1:0] load_base_d, load_base_q;
  logic [NumCtx-1:0][ProgAddrW-1:0] load_words_d, load_words_q;
  logic [NumCtx-1:0][ProgAddrW-1:0] received_d, received_q;
  logic [NumCtx-1:0] error_d, error_q;
  logic [NumCtx-1:0] done_d, done_q;
  logic [NumCtx-1:0] done_error_d, done_error_q;
  logic [NumCtx-1:0] switch_d, switch_q;
  logic [NumCtx-1:0] read_bank_d, read_bank_q;

  logic read_select, read_select_q, read_hold_q;
  logic read_fire;

  // Program read request, one context at a time
  assign read_select = read_hold_q ? read_select_q : !request_pending_q[0];
  assign prog_rd_valid_o = request_pending_q[read_select];
  assign read_fire = prog_rd_valid_o && prog_rd_ready_i;

  always_comb begin
    prog_rd_o.ctx   = ctx_t'(read_select);
    prog_rd_o.addr  = load_base_q[read_select];
    prog_rd_o.words = load_words_q[read_select];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_select_q <= 1'b0;
      read_hold_q   <= 1'b0;
    end else begin
      read_select_q <= read_select;
      read_hold_q   <= prog_rd_valid_o && !prog_rd_ready_i;
    end
  end

  assign prog_load_ready_o = ~loading_q;

  // Load and switch state
  always_comb begin
    active_d = active_q;
    valid_d = valid_q;
    length_d = length_q;
    loading_d = loading_q;
    load_bank_d = load_bank_q;
    switch_pending_d = switch_pending_q;
    switch_bank_d = switch_bank_q;
    request_pending_d = request_pending_q;
    load_base_d = load_base_q;
    load_words_d = load_words_q;
    received_d = received_q;
    error_d = error_q;
    done_d = '0;
    done_error_d = '0;
    switch_d = '0;

    for (int c = 0; c < NumCtx; c++) begin
      // Bank switch at launch, to the bank that completed its load last. A held launch, such as
      // a level step of a tree in progress, runs the old bank and leaves the switch pending.
      if (launch_i[c] && !hold_i[c] && switch_pending_q[c]) begin
        active_d[c] = switch_bank_q[c];
        switch_pending_d[c] = 1'b0;
        switch_d[c] = 1'b1;
      end

      // New load into the bank that the next launch leaves idle. A loaded bank that still waits
      // for its launch is kept, and the load fills the bank the context last ran, which runs
      // nothing until that launch. Without a waiting bank the load fills the other bank.
      if (prog_load_valid_i[c] && prog_load_ready_o[c]) begin
        loading_d[c] = 1'b1;
        load_bank_d[c] = switch_pending_d[c] ? !switch_bank_d[c] : !active_d[c];
        valid_d[c][load_bank_d[c]] = 1'b0;
        length_d[c][load_bank_d[c]] = prog_load_i[c].length;
        request_pending_d[c] = 1'b1;
        load_base_d[c] = prog_load_i[c].base;
        load_words_d[c] = ProgAddrW'((prog_load_i[c].length + 1'b1) >> 1);
        received_d[c] = '0;
        error_d[c] = 1'b0;
      end

      if (read_fire && read_select == c[0]) begin
        request_pending_d[c] = 1'b0;
      end

      // Returned words
      if (prog_data_valid_i && prog_data_i.ctx == ctx_t'(c) && loading_q[c]) begin
        received_d[c] = received_q[c] + 1'b1;
        error_d[c] = error_q[c] || prog_data_i.error;
        if (received_q[c] + 1'b1 == load_words_q[c]) begin
          loading_d[c] = 1'b0;
          done_d[c] = 1'b1;
          done_error_d[c] = error_d[c];
          valid_d[c][load_bank_q[c]] = !error_d[c];
          if (!error_d[c]) begin
            switch_pending_d[c] = 1'b1;
            switch_bank_d[c] = load_bank_q[c];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      valid_q <= '0;
      length_q <= '0;
      loading_q <= '0;
      load_bank_q <= '0;
      switch_pending_q <= '0;
      switch_bank_q <= '0;
      request_pending_q <= '0;
      load_base_q <= '0;
      load_words_q <= '0;
      received_q <= '0;
      error_q <= '0;
      done_q <= '0;
      done_error_q <= '0;
      switch_q <= '0;
      read_bank_q <= '0;
    end else begin
      active_q <= active_d;
      valid_q <= valid_d;
      length_q <= length_d;
      loading_q <= loading_d;
      load_bank_q <= load_bank_d;
      switch_pending_q <= switch_pending_d;
      switch_bank_q <= switch_bank_d;
      request_pending_q <= request_pending_d;
      load_base_q <= load_base_d;
      load_words_q <= load_words_d;
      received_q <= received_d;
      error_q <= error_d;
      done_q <= done_d;
      done_error_q <= done_error_d;
      switch_q <= switch_d;
      read_bank_q <= read_bank_d;
    end
  end

  assign prog_load_done_o = done_q;
  assign prog_load_error_o = done_error_q;
  assign bank_switch_o = switch_q;
  assign active_bank_o = active_q;

  // A loaded bank waiting for its launch counts as valid, so START can be taken
  for (genvar c = 0; c < NumCtx; c++) begin : g_status
    assign bank_valid_o[c] = switch_pending_q[c] || valid_q[c][active_q[c]];
    assign active_length_o[c] = length_q[c][active_q[c]];
  end

  // Bank RAMs
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    word_t [NumBanks-1:0] read_data;
    logic [NumBanks-1:0] write_enable, read_enable;

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign write_enable[b] = prog_data_valid_i && prog_data_i.ctx == ctx_t'(c) &&
          loading_q[c] && load_bank_q[c] == b[0];
      assign read_enable[b] = fetch_request_i[c] && active_q[c] == b[0];

      fn_ram_1p #(
          .WIDTH(WordW),
          .DEPTH(ProgWords)
      ) u_ram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .request_i   (write_enable[b] || read_enable[b]),
          .write_i     (write_enable[b]),
          .address_i   (write_enable[b] ? prog_data_i.index : fetch_address_i[c]),
          .write_data_i(prog_data_i.data),
          .read_data_o (read_data[b])
      );

      `FN_ASSERT(no_load_into_running_bank_a, !(write_enable[b] && read_enable[b]))
    end

    assign read_bank_d[c]  = fetch_request_i[c] ? active_q[c] : read_bank_q[c];
    assign fetch_data_o[c] = read_data[read_bank_q[c]];

    `FN_ASSERT(data_only_while_loading_a,
               prog_data_valid_i && prog_data_i.ctx == ctx_t'(c) |-> loading_q[c])
    `FN_ASSERT(data_index_in_range_a,
               prog_data_valid_i && prog_data_i.ctx == ctx_t'(c) |->
                   ProgAddrW'(prog_data_i.index) < load_words_q[c])
    `FN_ASSERT(load_length_in_range_a,
               prog_load_valid_i[c] |-> prog_load_i[c].length != '0 &&
                   prog_load_i[c].length <= ProgLenW'(ProgDepth))
  end

  // Checks
  `FN_ASSERT_HANDSHAKE(prog_rd_handshake_a, prog_rd_valid_o, prog_rd_ready_i, prog_rd_o)
  `FN_ASSERT_KNOWN(prog_data_valid_known_a, prog_data_valid_i)

endmodule
