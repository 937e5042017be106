/* Reference FP arithmetic for the common library testbenches, in C float and double */
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CANONICAL_NAN32 0x7FC00000u
#define CANONICAL_NAN16 0x7E00u
#define MIN_NORMAL32 0x1p-126

static float to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* Subnormal inputs are read as zero of the same sign */
static float flush_input(uint32_t bits) {
  if ((bits & 0x7F800000u) == 0) {
    bits &= 0x80000000u;
  }
  return to_float(bits);
}

/* Results whose exact magnitude is below 2^-126 become a zero of the exact sign */
static uint32_t finish(float rounded, double exact) {
  if (isnan(rounded)) {
    return CANONICAL_NAN32;
  }
  if (exact != 0.0 && fabs(exact) < MIN_NORMAL32) {
    return exact < 0.0 ? 0x80000000u : 0u;
  }
  return to_bits(rounded);
}

unsigned int fp_ref_add(unsigned int a, unsigned int b) {
  float x = flush_input(a);
  float y = flush_input(b);
  if (isnan(x) || isnan(y)) {
    return CANONICAL_NAN32;
  }
  volatile float sum = x + y;
  return finish(sum, (double)x + (double)y);
}

unsigned int fp_ref_mul(unsigned int a, unsigned int b) {
  float x = flush_input(a);
  float y = flush_input(b);
  if (isnan(x) || isnan(y)) {
    return CANONICAL_NAN32;
  }
  volatile float product = x * y;
  return finish(product, (double)x * (double)y);
}

/* Compare flags packed as {unordered, equal, greater} and the maximum, a on ties */
unsigned int fp_ref_compare(unsigned int a, unsigned int b) {
  float x = flush_input(a);
  float y = flush_input(b);
  if (isnan(x) || isnan(y)) {
    return 4u;
  }
  return (x == y ? 2u : 0u) | (x > y ? 1u : 0u);
}

unsigned int fp_ref_max(unsigned int a, unsigned int b) {
  float x = flush_input(a);
  float y = flush_input(b);
  if (isnan(x) || isnan(y)) {
    return CANONICAL_NAN32;
  }
  return to_bits(x >= y ? x : y);
}

unsigned int fp_ref_int32_to_fp32(int value) {
  volatile float result = (float)value;
  return to_bits(result);
}

unsigned int fp_ref_fp16_to_fp32(unsigned int bits) {
  uint16_t half = (uint16_t)bits;
  _Float16 value;
  memcpy(&value, &half, sizeof value);
  if (isnan((float)value)) {
    return CANONICAL_NAN32;
  }
  return to_bits((float)value);
}

unsigned int fp_ref_fp32_to_fp16(unsigned int bits) {
  float value = flush_input(bits);
  if (isnan(value)) {
    return CANONICAL_NAN16;
  }
  volatile _Float16 half = (_Float16)value;
  uint16_t result;
  _Float16 copy = half;
  memcpy(&result, &copy, sizeof result);
  return result;
}

int fp_ref_fp32_to_int8(unsigned int bits) {
  float value = flush_input(bits);
  if (isnan(value)) {
    return 0;
  }
  float rounded = nearbyintf(value);
  if (rounded > 127.0f) {
    return 127;
  }
  if (rounded < -127.0f) {
    return -127;
  }
  return (int)rounded;
}

#ifdef __cplusplus
}
#endif
