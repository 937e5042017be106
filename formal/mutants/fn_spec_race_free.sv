// Stand-in for the race pipeline in proofs of the whole controller. Its outputs are left
// undriven, so the proof takes them as free in every cycle, which covers every real race.

module fn_spec_race
  import fn_pkg::*;
  import fn_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sample_cfg_t sample_i,

    input logic                                          beat_valid_i,
    input argmax_upd_t                                   beat_i,
    input pos_t                                          entry_i,
    input logic        [TokenLanes-1:0]                  lanes_i,
    input logic        [TokenLanes-1:0][LaneOffsetW-1:0] offsets_i,

    output logic                     key_valid_o,
    output argmax_upd_t              key_o,
    output logic        [NumCtx-1:0] busy_o
);
endmodule
