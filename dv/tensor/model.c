/* Reference model of MATMUL for the tensor engine testbench: stimulus generators and expected rows */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CASES 256
#define LANES 128
#define TOKENS 8
#define GROUP 128
#define SCALE_WORDS 8
#define WORD_BYTES 32
#define MIN_NORMAL32 0x1p-126
#define CANONICAL_NAN32 0x7FC00000u

enum { SRC_WB = 0, SRC_KV_KEYS = 1, SRC_KV_VALUES = 2, SRC_DRAFT = 3 };
enum { FMT_INT4 = 0, FMT_INT8 = 1 };
enum { GROUP_128 = 0, GROUP_ALL_K = 1 };
enum { SCALE_STREAM = 0, SCALE_TABLE = 1, SCALE_IMMEDIATE = 2 };

typedef struct {
  int used;
  uint32_t seed;
  int src, fmt, group_mode, scale_mode;
  int k, n;
  uint32_t immediate;
  int8_t *acts; /* k x TOKENS */
} test_case;

static test_case cases[MAX_CASES];

static uint32_t hash4(uint32_t a, uint32_t b, uint32_t c, uint32_t d) {
  uint32_t h = a * 0x9E3779B1u ^ (b + 0x7F4A7C15u) * 0x85EBCA77u;
  h ^= (c + 0x165667B1u) * 0xC2B2AE3Du;
  h ^= (d + 0x27D4EB2Fu) * 0x27D4EB2Du;
  h ^= h >> 15;
  h *= 0x2C1B3C6Du;
  h ^= h >> 12;
  h *= 0x297A2D39u;
  h ^= h >> 15;
  return h;
}

/* Stimulus */

static int int4_weights(const test_case *c) {
  return c->src == SRC_DRAFT || (c->src == SRC_WB && c->fmt == FMT_INT4);
}

static int words_per_k(const test_case *c) {
  switch (c->src) {
    case SRC_WB: return c->fmt == FMT_INT4 ? 2 : 4;
    case SRC_KV_KEYS: return 4;
    case SRC_KV_VALUES: return (c->n + 31) / 32;
    default: return 0;
  }
}

static int tiles_of(const test_case *c) { return (c->n + LANES - 1) / LANES; }

static int groups_of(const test_case *c) {
  return c->group_mode == GROUP_ALL_K ? 1 : (c->k + GROUP - 1) / GROUP;
}

/* Weight of output channel j at input channel k; WB tiles are padded with zeros */
static int weight_of(const test_case *c, int j, int k) {
  uint32_t h = hash4(c->seed, 1, (uint32_t)j, (uint32_t)k);
  if (c->src == SRC_WB && j >= c->n) {
    return 0;
  }
  if (int4_weights(c)) {
    return (int)(h & 15u) - 8;
  }
  return (int)(h & 255u) - 128;
}

static int act_of(const test_case *c, int k, int t) {
  if (k < c->k) {
    return c->acts[k * TOKENS + t];
  }
  return (int)(hash4(c->seed, 2, (uint32_t)k, (uint32_t)t) & 255u) - 128;
}

/* FP16 scales: mostly normal values of both signs, some zeros and subnormals */
static uint32_t scale_bits(uint32_t h, int low_exponent, int span) {
  uint32_t sign = (h >> 31) << 15;
  uint32_t mantissa = (h >> 4) & 0x3FFu;
  uint32_t kind = h & 15u;
  if (kind == 0) {
    return sign;
  }
  if (kind == 1) {
    return sign | mantissa;
  }
  return sign | ((uint32_t)(low_exponent + (int)((h >> 16) % (uint32_t)span)) << 10) | mantissa;
}

static uint32_t wscale_of(const test_case *c, int tile, int group, int lane) {
  if (c->scale_mode == SCALE_IMMEDIATE) {
    return c->immediate;
  }
  return scale_bits(hash4(c->seed, 3, (uint32_t)(tile * 1024 + group), (uint32_t)lane), 3, 14);
}

static uint32_t ascale_of(const test_case *c, int t) {
  return scale_bits(hash4(c->seed, 4, (uint32_t)t, 0), 6, 10);
}

/* FP arithmetic: subnormal inputs read as zero, tiny results flush, NaN is canonical */

static float bits_to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t float_to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static float flush_in(uint32_t bits) {
  if ((bits & 0x7F800000u) == 0) {
    bits &= 0x80000000u;
  }
  return bits_to_float(bits);
}

static uint32_t round_out(float rounded, double exact) {
  if (isnan(rounded)) {
    return CANONICAL_NAN32;
  }
  if (exact != 0.0 && fabs(exact) < MIN_NORMAL32) {
    return exact < 0.0 ? 0x80000000u : 0u;
  }
  return float_to_bits(rounded);
}

static uint32_t fp32_mul(uint32_t a, uint32_t b) {
  float x = flush_in(a);
  float y = flush_in(b);
  if (isnan(x) || isnan(y)) {
    return CANONICAL_NAN32;
  }
  volatile float product = x * y;
  return round_out(product, (double)x * (double)y);
}

static uint32_t fp32_add(uint32_t a, uint32_t b) {
  float x = flush_in(a);
  float y = flush_in(b);
  if (isnan(x) || isnan(y)) {
    return CANONICAL_NAN32;
  }
  volatile float sum = x + y;
  return round_out(sum, (double)x + (double)y);
}

static uint32_t fp16_to_fp32(uint32_t h) {
  uint32_t sign = (h >> 15) & 1u;
  uint32_t exponent = (h >> 10) & 31u;
  uint32_t mantissa = h & 0x3FFu;
  if (exponent == 31) {
    return mantissa ? CANONICAL_NAN32 : (sign << 31) | 0x7F800000u;
  }
  if (exponent == 0) {
    float value = ldexpf((float)mantissa, -24);
    return (sign << 31) | float_to_bits(value);
  }
  return (sign << 31) | ((exponent + 112u) << 23) | (mantissa << 13);
}

static uint32_t int32_to_fp32(int32_t value) {
  volatile float converted = (float)value;
  return float_to_bits(converted);
}

/* Interface */

int tm_case(int id, int seed, int src, int fmt, int group_mode, int scale_mode, int k, int n,
            int immediate) {
  if (id < 0 || id >= MAX_CASES) {
    return 0;
  }
  test_case *c = &cases[id];
  free(c->acts);
  memset(c, 0, sizeof *c);
  c->used = 1;
  c->seed = (uint32_t)seed;
  c->src = src;
  c->fmt = fmt;
  c->group_mode = group_mode;
  c->scale_mode = scale_mode;
  c->k = k;
  c->n = n;
  c->immediate = (uint32_t)immediate & 0xFFFFu;
  c->acts = (int8_t *)malloc((size_t)k * TOKENS);
  for (int kk = 0; kk < k; kk++) {
    for (int t = 0; t < TOKENS; t++) {
      c->acts[kk * TOKENS + t] = (int8_t)((hash4(c->seed, 5, (uint32_t)kk, (uint32_t)t) & 255u) - 128);
    }
  }
  return 1;
}

/* Words of the ring stream: WB with group scales, K tiles or V rows */
int tm_stream_length(int id) {
  const test_case *c = &cases[id];
  int wpk = words_per_k(c);
  switch (c->src) {
    case SRC_WB: return tiles_of(c) * (groups_of(c) * SCALE_WORDS + c->k * wpk);
    case SRC_KV_KEYS: return tiles_of(c) * c->k * wpk;
    case SRC_KV_VALUES: return c->k * wpk;
    default: return 0;
  }
}

static void put_byte(svBitVecVal *word, int index, uint32_t value) {
  word[index / 4] &= ~(0xFFu << (8 * (index % 4)));
  word[index / 4] |= (value & 0xFFu) << (8 * (index % 4));
}

static void weight_row_word(const test_case *c, int tile, int k, int part, svBitVecVal *word) {
  memset(word, 0, WORD_BYTES);
  if (int4_weights(c)) {
    for (int byte = 0; byte < WORD_BYTES; byte++) {
      int lane = part * 64 + byte * 2;
      uint32_t low = (uint32_t)weight_of(c, tile * LANES + lane, k) & 15u;
      uint32_t high = (uint32_t)weight_of(c, tile * LANES + lane + 1, k) & 15u;
      put_byte(word, byte, low | (high << 4));
    }
  } else {
    for (int byte = 0; byte < WORD_BYTES; byte++) {
      put_byte(word, byte, (uint32_t)weight_of(c, tile * LANES + part * 32 + byte, k));
    }
  }
}

static void scale_word(const test_case *c, int tile, int group, int part, svBitVecVal *word) {
  for (int i = 0; i < 16; i++) {
    /* Scale words that the command does not use differ from the ones it does */
    uint32_t bits = scale_bits(hash4(c->seed, 7, (uint32_t)(tile * 1024 + group),
                                     (uint32_t)(part * 16 + i)), 3, 14);
    if (c->scale_mode == SCALE_STREAM) {
      bits = wscale_of(c, tile, group, part * 16 + i);
    }
    put_byte(word, 2 * i, bits);
    put_byte(word, 2 * i + 1, bits >> 8);
  }
}

void tm_stream_word(int id, int index, svBitVecVal *word) {
  const test_case *c = &cases[id];
  int wpk = words_per_k(c);
  memset(word, 0, WORD_BYTES);
  if (c->src == SRC_WB) {
    int groups = groups_of(c);
    int tile_words = groups * SCALE_WORDS + c->k * wpk;
    int tile = index / tile_words;
    int rest = index % tile_words;
    int full_group = SCALE_WORDS + (c->group_mode == GROUP_ALL_K ? c->k : GROUP) * wpk;
    int group = rest / full_group;
    int in_group = rest % full_group;
    if (in_group < SCALE_WORDS) {
      scale_word(c, tile, group, in_group, word);
    } else {
      int row = (in_group - SCALE_WORDS) / wpk;
      int k = (c->group_mode == GROUP_ALL_K ? 0 : group * GROUP) + row;
      weight_row_word(c, tile, k, (in_group - SCALE_WORDS) % wpk, word);
    }
  } else if (c->src == SRC_KV_KEYS) {
    int tile = index / (c->k * wpk);
    int rest = index % (c->k * wpk);
    weight_row_word(c, tile, rest / wpk, rest % wpk, word);
  } else if (c->src == SRC_KV_VALUES) {
    weight_row_word(c, 0, index / wpk, index % wpk, word);
  }
}

/* Draft beat: 128 INT4 weights of one tile and input channel, then the last flag in bit 0 */
void tm_draft_beat(int id, int beat, svBitVecVal *bits) {
  const test_case *c = &cases[id];
  int tile = beat / c->k;
  int k = beat % c->k;
  memset(bits, 0, 68);
  uint32_t last = beat == tiles_of(c) * c->k - 1;
  bits[0] = last;
  for (int lane = 0; lane < LANES; lane++) {
    uint32_t nibble = (uint32_t)weight_of(c, tile * LANES + lane, k) & 15u;
    int bit = 1 + 4 * lane;
    bits[bit / 32] |= nibble << (bit % 32);
    if (bit % 32 > 28) {
      bits[bit / 32 + 1] |= nibble >> (32 - bit % 32);
    }
  }
}

/* TB words: activation rows, the token scale word and the scale table */
void tm_act_word(int id, int index, svBitVecVal *word) {
  const test_case *c = &cases[id];
  memset(word, 0, WORD_BYTES);
  for (int row = 0; row < 4; row++) {
    for (int t = 0; t < TOKENS; t++) {
      put_byte(word, row * 8 + t, (uint32_t)act_of(c, index * 4 + row, t));
    }
  }
}

void tm_ascale_word(int id, svBitVecVal *word) {
  const test_case *c = &cases[id];
  memset(word, 0, WORD_BYTES);
  for (int t = 0; t < TOKENS; t++) {
    put_byte(word, 2 * t, ascale_of(c, t));
    put_byte(word, 2 * t + 1, ascale_of(c, t) >> 8);
  }
  for (int byte = 16; byte < WORD_BYTES; byte++) {
    put_byte(word, byte, hash4(c->seed, 6, (uint32_t)byte, 0));
  }
}

int tm_table_length(int id) {
  const test_case *c = &cases[id];
  return tiles_of(c) * groups_of(c) * SCALE_WORDS;
}

void tm_table_word(int id, int index, svBitVecVal *word) {
  const test_case *c = &cases[id];
  int groups = groups_of(c);
  int entry = index / SCALE_WORDS;
  int part = index % SCALE_WORDS;
  memset(word, 0, WORD_BYTES);
  for (int i = 0; i < 16; i++) {
    uint32_t bits = wscale_of(c, entry / groups, entry % groups, part * 16 + i);
    put_byte(word, 2 * i, bits);
    put_byte(word, 2 * i + 1, bits >> 8);
  }
}

/* Expected FP32 row of output channel j, token 0 in the low bits */
void tm_expect(int id, int j, svBitVecVal *row) {
  const test_case *c = &cases[id];
  int tile = j / LANES;
  int lane = j % LANES;
  int group_size = c->group_mode == GROUP_ALL_K ? c->k : GROUP;
  int groups = groups_of(c);
  for (int t = 0; t < TOKENS; t++) {
    uint32_t sum = 0;
    uint32_t ascale = fp16_to_fp32(ascale_of(c, t));
    for (int g = 0; g < groups; g++) {
      int64_t acc = 0;
      int first = g * group_size;
      int end = first + group_size < c->k ? first + group_size : c->k;
      for (int k = first; k < end; k++) {
        acc += (int64_t)weight_of(c, j, k) * act_of(c, k, t);
      }
      uint32_t s = fp32_mul(fp16_to_fp32(wscale_of(c, tile, g, lane)), ascale);
      uint32_t v = int32_to_fp32((int32_t)acc);
      uint32_t p = fp32_mul(v, s);
      sum = fp32_add(sum, p);
    }
    row[t] = sum;
  }
}

int tm_mac_cycles(int id) {
  const test_case *c = &cases[id];
  return tiles_of(c) * c->k;
}

#ifdef __cplusplus
}
#endif
