// Proof stand-in for the program banks of fn_sched, with every output free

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

  (* anyseq *) logic [NumCtx-1:0] free_load_ready, free_done, free_error, free_switch;
  (* anyseq *) logic [NumCtx-1:0] free_valid, free_active;
  (* anyseq *) logic free_rd_valid;
  (* anyseq *) prog_rd_req_t free_rd;
  (* anyseq *) logic [NumCtx-1:0][ProgLenW-1:0] free_length;
  (* anyseq *) word_t [NumCtx-1:0] free_data;

  assign prog_load_ready_o = free_load_ready;
  assign prog_load_done_o = free_done;
  assign prog_load_error_o = free_error;
  assign prog_rd_valid_o = free_rd_valid;
  assign prog_rd_o = free_rd;
  assign bank_switch_o = free_switch;
  assign bank_valid_o = free_valid;
  assign active_bank_o = free_active;
  assign active_length_o = free_length;
  assign fetch_data_o = free_data;

endmodule
