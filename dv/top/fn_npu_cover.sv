// Test plan cover points seen at the ports of fn_npu, bound into every top-level testbench

module fn_npu_cover
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_regs_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input lite_req_t                     s_axil_req_i,
    input lite_rsp_t                     s_axil_rsp_o,
    input lp_rd_req_t                    m_axi_lpr0_req_o,
    input lp_rd_rsp_t                    m_axi_lpr0_rsp_i,
    input lp_rd_req_t                    m_axi_lpr1_req_o,
    input lp_rd_rsp_t                    m_axi_lpr1_rsp_i,
    input lp_wr_req_t                    m_axi_lpw_req_o,
    input lp_wr_rsp_t                    m_axi_lpw_rsp_i,
    // Commit events and the target's committed length, from the speculation controller
    input ctx_state_e [NumCtx-1:0]       ctx_state,
    input ctx_cfg_t   [NumCtx-1:0]       ctx_cfg,
    input logic                          token_commit,
    input logic       [       3:0]       accepted,
    input logic       [       3:0]       rejected,
    input logic       [NumCtx-1:0][31:0] kv_len
);

  localparam int unsigned Slots = 1 << $bits(m_axi_lpw_req_o.aw.id.slot);

  // Register port
  logic write_taken, lite_busy_q;

  assign write_taken = s_axil_req_i.aw_valid && s_axil_rsp_o.aw_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lite_busy_q <= 1'b0;
    end else begin
      lite_busy_q <= s_axil_req_i.ar_valid || s_axil_req_i.aw_valid || s_axil_req_i.w_valid
          || s_axil_rsp_o.r_valid || s_axil_rsp_o.b_valid;
    end
  end

  // The port takes the write first and the read after it, so the read is only presented
  cp_reg_read_write_same_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_taken && s_axil_req_i.ar_valid && s_axil_req_i.ar.addr == s_axil_req_i.aw.addr);

  cp_reset_in_flight :
  cover property (@(negedge rst_ni) lite_busy_q);

  // Read errors while the other context runs
  logic [1:0] error_beat;
  logic [1:0][NumCtx-1:0] beat_ctx;

  assign error_beat[0] = m_axi_lpr0_rsp_i.r_valid && m_axi_lpr0_req_o.r_ready
      && m_axi_lpr0_rsp_i.r.resp inside {RespSlverr, RespDecerr};
  assign error_beat[1] = m_axi_lpr1_rsp_i.r_valid && m_axi_lpr1_req_o.r_ready
      && m_axi_lpr1_rsp_i.r.resp inside {RespSlverr, RespDecerr};
  assign beat_ctx[0] = m_axi_lpr0_rsp_i.r.id.ctx;
  assign beat_ctx[1] = m_axi_lpr1_rsp_i.r.id.ctx;

  cp_axi_error_other_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (error_beat[0] && ctx_state[!beat_ctx[0]] == CtxRunning)
    || (error_beat[1] && ctx_state[!beat_ctx[1]] == CtxRunning));

  // Interleaved read beats
  logic [1:0] beat_taken, open_q;
  lp_id_t [1:0] beat_id, last_id_q;

  assign beat_taken[0] = m_axi_lpr0_rsp_i.r_valid && m_axi_lpr0_req_o.r_ready;
  assign beat_taken[1] = m_axi_lpr1_rsp_i.r_valid && m_axi_lpr1_req_o.r_ready;
  assign beat_id[0] = m_axi_lpr0_rsp_i.r.id;
  assign beat_id[1] = m_axi_lpr1_rsp_i.r.id;

  for (genvar port = 0; port < 2; port++) begin : g_read
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        open_q[port] <= 1'b0;
      end else if (beat_taken[port]) begin
        open_q[port] <= port ? !m_axi_lpr1_rsp_i.r.last : !m_axi_lpr0_rsp_i.r.last;
        last_id_q[port] <= beat_id[port];
      end
    end

    cp_read_interleaved :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      beat_taken[port] && open_q[port] && beat_id[port] != last_id_q[port]);
  end

  // Write responses out of order: a response while an older write waits for its own
  logic [Slots-1:0] write_open_q;
  logic [Slots-1:0][31:0] write_sent_q;
  logic [31:0] write_count_q;
  logic response_taken, older_open;
  logic [$bits(m_axi_lpw_req_o.aw.id.slot)-1:0] response_slot;

  assign response_taken = m_axi_lpw_rsp_i.b_valid && m_axi_lpw_req_o.b_ready;
  assign response_slot  = m_axi_lpw_rsp_i.b.id.slot;

  always_comb begin
    older_open = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (write_open_q[slot] && write_sent_q[slot] < write_sent_q[response_slot]) begin
        older_open = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_open_q  <= '0;
      write_count_q <= '0;
    end else begin
      if (response_taken) write_open_q[response_slot] <= 1'b0;
      if (m_axi_lpw_req_o.aw_valid && m_axi_lpw_rsp_i.aw_ready) begin
        write_open_q[m_axi_lpw_req_o.aw.id.slot] <= 1'b1;
        write_sent_q[m_axi_lpw_req_o.aw.id.slot] <= write_count_q;
        write_count_q <= write_count_q + 1'b1;
      end
    end
  end

  cp_write_response_reordered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) response_taken && older_open);

  // All-accept runs: the target's committed length where the run of commits that accepted every
  // draft began, that is at the last commit that rejected a draft or verified none
  logic all_accept, streak_wrapped;
  logic [31:0] streak_from_q;

  assign all_accept = token_commit && accepted != '0 && rejected == '0;
  assign streak_wrapped = (kv_len[0] >> ctx_cfg[0].kv_cap_log2)
      != (streak_from_q >> ctx_cfg[0].kv_cap_log2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      streak_from_q <= '0;
    end else if (token_commit && !all_accept) begin
      streak_from_q <= kv_len[0];
    end
  end

  cp_all_accept_ring_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) all_accept && streak_wrapped);

endmodule

bind fn_npu fn_npu_cover u_fn_npu_cover (.*);
