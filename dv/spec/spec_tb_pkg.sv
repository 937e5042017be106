// Reference argmax rule and logit generator shared by the speculation controller testbenches
package spec_tb_pkg;

  import fn_pkg::*;

  typedef logic [31:0] fp32_bits_t;

  localparam fp32_bits_t PositiveZero = 32'h0000_0000;
  localparam fp32_bits_t NegativeZero = 32'h8000_0000;
  localparam fp32_bits_t PositiveInf = 32'h7F80_0000;
  localparam fp32_bits_t NegativeInf = 32'hFF80_0000;
  localparam fp32_bits_t QuietNan = 32'h7FC0_0000;

  function automatic bit is_nan(fp32_bits_t value);
    return value[30:23] == 8'hFF && value[22:0] != '0;
  endfunction

  // Subnormals compare as zero, and both zeros are one value. We decode by hand because one of
  // our simulators turns an FP32 infinity from $bitstoshortreal into a wrong value.
  localparam real Infinity = 1.0e300;

  function automatic real value_of(fp32_bits_t value);
    real magnitude;
    if (value[30:23] == '0) return 0.0;
    if (value[30:23] == 8'hFF) magnitude = Infinity;
    else magnitude = (1.0 + real'(value[22:0]) / 8388608.0) * 2.0 ** (real'(value[30:23]) - 127.0);
    return value[31] ? -magnitude : magnitude;
  endfunction

  // Running maximum of one lane, updated as the specification states
  typedef struct {
    bit empty;
    fp32_bits_t value;
    int index;
  } lane_max_t;

  function automatic void lane_clear(ref lane_max_t lane);
    lane.empty = 1'b1;
    lane.value = '0;
    lane.index = 0;
  endfunction

  function automatic void lane_fold(ref lane_max_t lane, input fp32_bits_t logit,
                                    input int channel);
    if (is_nan(logit)) return;
    if (lane.empty || value_of(
            logit
        ) > value_of(
            lane.value
        ) || (value_of(
            logit
        ) == value_of(
            lane.value
        ) && channel < lane.index)) begin
      lane.empty = 1'b0;
      lane.value = logit;
      lane.index = channel;
    end
  endfunction

  function automatic int lane_result(lane_max_t lane);
    return lane.empty ? 0 : lane.index;
  endfunction

  // Values
  function automatic fp32_bits_t random_nan();
    fp32_bits_t value;
    value = {$urandom_range(1, 0), 8'hFF, 23'($urandom)};
    if (value[22:0] == '0) value[0] = 1'b1;
    return value;
  endfunction

  function automatic fp32_bits_t random_normal(bit negative, int exponent_low, int exponent_high);
    return {negative, 8'($urandom_range(exponent_high, exponent_low)), 23'($urandom)};
  endfunction

  function automatic fp32_bits_t random_value();
    case ($urandom_range(
        9, 0
    ))
      0: return PositiveZero;
      1: return NegativeZero;
      2: return {1'b0, 8'h00, 23'($urandom_range(32'h7F_FFFF, 1))};
      3: return {1'b1, 8'h00, 23'($urandom_range(32'h7F_FFFF, 1))};
      4: return NegativeInf;
      5: return PositiveInf;
      6: return random_nan();
      7: return random_normal(1'b1, 1, 254);
      default: return random_normal(1'b0, 1, 254);
    endcase
  endfunction

  // The peak of a lane: mostly a large positive value, sometimes a zero, an infinity or a
  // negative value, so that every part of the order is crossed
  function automatic fp32_bits_t random_peak();
    case ($urandom_range(
        11, 0
    ))
      0: return PositiveInf;
      1: return $urandom_range(1, 0) ? PositiveZero : NegativeZero;
      2: return random_normal(1'b1, 100, 140);
      3: return {1'b0, 8'h00, 23'($urandom_range(32'h7F_FFFF, 1))};
      default: return random_normal(1'b0, 120, 160);
    endcase
  endfunction

  // A value that the peak beats, and one that ties with it
  function automatic fp32_bits_t random_below(fp32_bits_t peak);
    fp32_bits_t candidate;
    for (int attempt = 0; attempt < 8; attempt++) begin
      candidate = random_value();
      if (is_nan(candidate) || value_of(candidate) < value_of(peak)) return candidate;
    end
    return random_nan();
  endfunction

  function automatic fp32_bits_t random_tie(fp32_bits_t peak);
    if (value_of(peak) == 0.0) begin
      case ($urandom_range(
          3, 0
      ))
        0: return PositiveZero;
        1: return NegativeZero;
        2: return {1'b0, 8'h00, 23'($urandom_range(32'h7F_FFFF, 1))};
        default: return {1'b1, 8'h00, 23'($urandom_range(32'h7F_FFFF, 1))};
      endcase
    end
    return peak;
  endfunction

  // Logit of a channel in a lane whose argmax must be the wanted channel. Ties are placed
  // only above the wanted channel, where the rule keeps the wanted one.
  function automatic fp32_bits_t logit_for(fp32_bits_t peak, int wanted, int channel,
                                           int tie_percent);
    if (channel == wanted) return peak;
    if (channel > wanted && $urandom_range(99, 0) < tie_percent) return random_tie(peak);
    return random_below(peak);
  endfunction

  // Channel order of one LM head: tiles of 128 channels, ascending inside a tile, tiles shuffled
  localparam int unsigned TileChannels = 128;

  function automatic void tile_order(int vocabulary, bit shuffle, ref int tiles[$]);
    int count;
    tiles.delete();
    count = (vocabulary + TileChannels - 1) / TileChannels;
    for (int tile = 0; tile < count; tile++) tiles.push_back(tile);
    if (shuffle) tiles.shuffle();
  endfunction

endpackage
