// Reference imports and corner-biased operands for the FP testbenches
package fp_stimulus_pkg;

  import "DPI-C" function int unsigned fp_ref_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fp_ref_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fp_ref_compare(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fp_ref_max(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fp_ref_int32_to_fp32(input int value);
  import "DPI-C" function int unsigned fp_ref_fp16_to_fp32(input int unsigned bits);
  import "DPI-C" function int unsigned fp_ref_fp32_to_fp16(input int unsigned bits);
  import "DPI-C" function int fp_ref_fp32_to_int8(input int unsigned bits);

  function automatic int unsigned pack(bit sign, int unsigned exponent, int unsigned mantissa);
    return {sign, exponent[7:0], mantissa[22:0]};
  endfunction

  // Mantissa with only a few bits set, so products and sums land on exact ties often
  function automatic int unsigned sparse_mantissa();
    int unsigned mantissa = 0;
    int unsigned bits = $urandom_range(0, 3);
    for (int index = 0; index < bits; index++) begin
      mantissa |= 1 << $urandom_range(0, 22);
    end
    return mantissa;
  endfunction

  // One operand drawn from the classes that break FP units
  function automatic int unsigned random_fp32();
    bit sign = 1'($urandom);
    case ($urandom_range(
        0, 15
    ))
      0: return pack(sign, 0, 0);
      1: return pack(sign, 0, $urandom_range(1, 32'h7F_FFFF));
      2: return pack(sign, $urandom_range(1, 3), $urandom);
      3: return pack(sign, $urandom_range(250, 254), $urandom);
      4: return pack(sign, 255, 0);
      5: return pack(sign, 255, $urandom_range(1, 32'h7F_FFFF));
      6: return pack(sign, 254, 32'h7F_FFFF);
      7: return pack(sign, 1, 0);
      8, 9: return pack(sign, $urandom_range(117, 137), sparse_mantissa());
      10, 11: return pack(sign, $urandom_range(117, 137), $urandom);
      default: return $urandom;
    endcase
  endfunction

  // Second operand of an addition, often close to the first
  function automatic int unsigned random_addend(int unsigned a);
    int unsigned exponent = (a >> 23) & 32'hFF;
    int unsigned mantissa = a & 32'h7F_FFFF;
    bit sign = a[31];
    int unsigned shifted_exponent;
    case ($urandom_range(
        0, 7
    ))
      // Cancellation within a few units in the last place
      0: return pack(!sign, exponent, mantissa ^ $urandom_range(0, 7));
      // Exponents one or two apart with opposite signs
      1: begin
        shifted_exponent = exponent + $urandom_range(0, 4) - 2;
        return pack(!sign, shifted_exponent, $urandom);
      end
      // Half an ulp and nearby, for ties
      2: begin
        shifted_exponent = exponent > 26 ? exponent - $urandom_range(23, 26) : 0;
        return pack(
            1'($urandom), shifted_exponent, $urandom_range(0, 1) == 0 ? 0 : sparse_mantissa()
        );
      end
      // Near the smallest normal
      3: return pack(1'($urandom), $urandom_range(1, 2), $urandom);
      default: return random_fp32();
    endcase
  endfunction

  // Second operand of a product, often steering it near underflow, overflow or a tie
  function automatic int unsigned random_factor(int unsigned a);
    int signed exponent = int'((a >> 23) & 32'hFF);
    bit sign = 1'($urandom);
    int signed target;
    case ($urandom_range(
        0, 7
    ))
      0: begin
        target = 127 + 1 - exponent + $urandom_range(0, 4) - 2;
        return pack(sign, target < 1 ? 1 : (target > 254 ? 254 : target), $urandom);
      end
      1: begin
        target = 127 + 254 - exponent + $urandom_range(0, 2) - 1;
        return pack(sign, target < 1 ? 1 : (target > 254 ? 254 : target), $urandom);
      end
      2: return pack(sign, $urandom_range(100, 150), sparse_mantissa());
      3: begin
        target = 127 + 1 - exponent;
        return pack(
            sign, target < 1 ? 1 : (target > 254 ? 254 : target), 32'h7F_FFFF - $urandom_range(0, 3)
        );
      end
      default: return random_fp32();
    endcase
  endfunction

endpackage
