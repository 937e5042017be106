// Constants and types of the vector unit
package fn_vec_pkg;

  import fn_fp_pkg::*;

  // Geometry
  localparam int unsigned Lanes = 16;
  localparam int unsigned Tokens = 8;
  localparam int unsigned ReadLanes = 4;
  localparam int unsigned WriteLanes = 2;
  localparam int unsigned Partials = 16;
  localparam int unsigned PartialW = $clog2(Partials);
  localparam int unsigned RowW = 18;

  // FP32 constants of the lanes and the token unit
  localparam fp32_t FpOne = 32'h3F80_0000;
  localparam fp32_t FpNegZero = 32'h8000_0000;
  localparam fp32_t FpPosZero = 32'h0000_0000;
  localparam fp32_t FpNegInf = 32'hFF80_0000;
  localparam fp32_t FpPosInf = 32'h7F80_0000;
  localparam fp32_t ExpLimit = 32'h42B2_0000;
  localparam fp32_t InvInt8Max = 32'h3C01_0204;

  // Pipeline latencies of the fixed-point table functions
  localparam int unsigned RcpLatency = 6;
  localparam int unsigned ExpLatency = 11;
  localparam int unsigned RsqrtLatency = 8;

  // Lane entry to the reciprocal output of SWIGLU: exp, the adder for 1 + e, reciprocal
  localparam int unsigned SwigluRcpDelay = ExpLatency + FP32_ADD_LATENCY + RcpLatency;
  localparam int unsigned FormatLatency = 2;

  // Total-order key of the max reduction
  function automatic logic [31:0] max_key(fp32_t value);
    fp32_t flushed;
    flushed = fp32_is_zero(value) ? {value.sign, 31'd0} : value;
    return flushed.sign ? ~flushed : {1'b1, flushed[30:0]};
  endfunction

  function automatic fp32_t max_select(fp32_t running, fp32_t value);
    fp32_t flushed;
    flushed = fp32_is_zero(value) ? {value.sign, 31'd0} : value;
    return (max_key(flushed) > max_key(running)) ? flushed : running;
  endfunction

  // Exact scaling by 2^shift with flush below 2^-126 and overflow to infinity
  function automatic fp32_t scale_pow2(fp32_t value, logic signed [9:0] shift);
    logic signed [10:0] exponent;
    fp32_t result;
    exponent = 11'(signed'({3'b000, value.exponent})) + 11'(shift);
    result   = value;
    if (value.exponent == '0) begin
      result = {value.sign, 31'd0};
    end else if (exponent <= 0) begin
      result = {value.sign, 31'd0};
    end else if (exponent >= 255) begin
      result = {value.sign, 8'hFF, 23'd0};
    end else begin
      result.exponent = 8'(exponent);
    end
    return result;
  endfunction

  // Passes of a command
  typedef enum logic [2:0] {
    PassMain   = 3'd0,
    PassReduce = 3'd1,
    PassExp    = 3'd2,
    PassNorm   = 3'd3,
    PassScale  = 3'd4,
    PassMove   = 3'd5
  } pass_e;

  // Result taps of a lane
  typedef enum logic [2:0] {
    TapMulA = 3'd0,
    TapAdd  = 3'd1,
    TapExp  = 3'd2,
    TapMulD = 3'd3,
    TapMulE = 3'd4
  } tap_e;

  // Lane settings, fixed for a pass
  typedef struct packed {
    tap_e tap;
    logic add_uses_mul_b;
    logic add_subtract;
  } lane_cfg_t;

  // Per-token work between passes
  typedef enum logic [1:0] {
    FinishRms        = 2'd0,
    FinishSoftmaxMax = 2'd1,
    FinishSoftmaxSum = 2'd2,
    FinishQuantize   = 2'd3
  } finish_e;

  // Exact conversion of a row count to FP32
  function automatic fp32_t count_to_fp32(logic [RowW-1:0] count);
    int unsigned top;
    fp32_t result;
    top = 0;
    for (int index = 0; index < RowW; index++) begin
      if (count[index]) begin
        top = index;
      end
    end
    result = '0;
    if (count != '0) begin
      result.exponent = 8'(FP32_BIAS + top);
      result.mantissa = 23'({count, 23'd0} >> top);
    end
    return result;
  endfunction

  // Output format of a pass
  typedef enum logic [1:0] {
    OutNone = 2'd0,
    OutFp32 = 2'd1,
    OutFp16 = 2'd2,
    OutInt8 = 2'd3
  } out_e;

  // Read group descriptor
  typedef struct packed {
    logic [RowW-1:0] index;
    logic second;
    logic gamma;
  } desc_t;

  // Output queue
  localparam int unsigned QueueDepth = 128;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  // Token positions, wide enough for the window span below the first kept row
  localparam int unsigned PosCalcW = fn_pkg::PosW + 2;
  typedef logic signed [PosCalcW-1:0] pos_calc_t;

  // Command settings, fixed from setup to completion. Rows are counted from the window start:
  // rows below region_row are slots below the region base, kept by token t from keep_low[t] on,
  // and row region_row + j is region slot j, kept where visible[t][j] is set and summed into
  // partial region_partial[j]. Rows from region_end on are kept by no token.
  typedef struct packed {
    fn_pkg::vector_ops_t ops;
    logic [RowW-1:0] count;
    logic [RowW-1:0] channel_words;
    logic [RowW-1:0] token_words;
    fn_pkg::tb_addr_t [Tokens-1:0] row_offset;
    logic [PartialW-1:0] start_partial;
    pos_calc_t [Tokens-1:0] keep_low;
    pos_calc_t region_row;
    pos_calc_t region_end;
    logic [Tokens-1:0][Tokens-1:0] visible;
    logic [Tokens-1:0][PartialW-1:0] region_partial;
  } command_t;

  // Settings of the running pass
  typedef struct packed {
    pass_e pass;
    out_e out;
    lane_cfg_t [1:0] lane;
  } pass_cfg_t;

  // Read group leaving the reader
  typedef struct packed {
    logic [ReadLanes-1:0] lanes;
    desc_t desc;
    fn_pkg::word_t [ReadLanes-1:0] data;
  } read_group_t;

  // Operands of one lane
  typedef struct packed {
    fp32_t a1;
    fp32_t b1;
    fp32_t a2;
    fp32_t b2;
    fp32_t side;
  } operand_t;

endpackage
