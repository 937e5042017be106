/* Expected values of the vector unit, written from the vector numerics in C float */
#include <math.h>
#include <stdint.h>
#include <string.h>

#define TB_WORDS 4096
#define WORD_INTS 8
#define CANONICAL_NAN32 0x7FC00000u
#define CANONICAL_NAN16 0x7E00u
#define MIN_NORMAL32 0x1p-126
#define TABLE_BOUND 0x1p-22

enum { F_RMSNORM, F_ROPE, F_SWIGLU, F_SOFTMAX, F_ADD, F_QUANTIZE, F_REQUANT, F_TOFP16, F_TOFP32,
       F_TRANSPOSE, F_COPY, F_SCALE };
enum { E_INT8, E_FP16, E_FP32 };

static uint32_t memory[TB_WORDS][WORD_INTS];
static uint32_t rcp_table[128], rsqrt_table[128], exp_table[64];
static int tables_ready;
static long bound_failures, bound_checks;

static float to_float(uint32_t bits) { float v; memcpy(&v, &bits, 4); return v; }
static uint32_t to_bits(float v) { uint32_t b; memcpy(&b, &v, 4); return b; }

/* Basic operations */
static uint32_t flush_in(uint32_t b) { return (b & 0x7F800000u) == 0 ? (b & 0x80000000u) : b; }
static int is_nan(uint32_t b) { return (b & 0x7F800000u) == 0x7F800000u && (b & 0x7FFFFFu); }

static uint32_t finish(float rounded, double exact) {
  if (isnan(rounded)) return CANONICAL_NAN32;
  if (exact != 0.0 && fabs(exact) < MIN_NORMAL32) return exact < 0.0 ? 0x80000000u : 0u;
  return to_bits(rounded);
}

static uint32_t add(uint32_t a, uint32_t b) {
  float x = to_float(flush_in(a)), y = to_float(flush_in(b));
  if (isnan(x) || isnan(y)) return CANONICAL_NAN32;
  volatile float s = x + y;
  return finish(s, (double)x + (double)y);
}

static uint32_t sub(uint32_t a, uint32_t b) { return add(a, b ^ 0x80000000u); }

static uint32_t mul(uint32_t a, uint32_t b) {
  float x = to_float(flush_in(a)), y = to_float(flush_in(b));
  if (isnan(x) || isnan(y)) return CANONICAL_NAN32;
  volatile float p = x * y;
  return finish(p, (double)x * (double)y);
}

static uint32_t fp32_of_fp16(uint16_t h) {
  _Float16 v;
  memcpy(&v, &h, 2);
  if (isnan((float)v)) return CANONICAL_NAN32;
  return to_bits((float)v);
}

static uint16_t fp16_of_fp32(uint32_t b) {
  float v = to_float(flush_in(b));
  if (isnan(v)) return CANONICAL_NAN16;
  volatile _Float16 h = (_Float16)v;
  _Float16 copy = h;
  uint16_t r;
  memcpy(&r, &copy, 2);
  return r;
}

static int8_t int8_of_fp32(uint32_t b) {
  float v = to_float(flush_in(b));
  if (isnan(v)) return 0;
  float r = nearbyintf(v);
  if (r > 127.0f) return 127;
  if (r < -127.0f) return -127;
  return (int8_t)r;
}

/* Exact scaling by 2^k with flush and overflow */
static uint32_t scale_pow2(uint32_t y, int k) {
  double v = ldexp((double)to_float(y), k);
  if (fabs(v) < MIN_NORMAL32) return v < 0 ? 0x80000000u : 0u;
  if (fabs(v) >= 0x1p128) return (y & 0x80000000u) | 0x7F800000u;
  return to_bits((float)v);
}

static uint32_t max_key(uint32_t b) {
  b = flush_in(b);
  return (b & 0x80000000u) ? ~b : (b | 0x80000000u);
}

static uint32_t max_select(uint32_t running, uint32_t value) {
  value = flush_in(value);
  return max_key(value) > max_key(running) ? value : running;
}

/* Tables */
static void make_tables(void) {
  if (tables_ready) return;
  for (int i = 0; i < 128; i++) {
    rcp_table[i] = to_bits((float)(1.0 / (1.0 + (2.0 * i + 1.0) / 256.0)));
    int b = i / 64, j = i % 64;
    rsqrt_table[i] = to_bits((float)(1.0 / sqrt(ldexp(1.0 + (2.0 * j + 1.0) / 128.0, b))));
  }
  for (int i = 0; i < 64; i++) exp_table[i] = to_bits((float)exp2(i / 64.0));
  tables_ready = 1;
}

static void check_bound(uint32_t result, double reference) {
  if (!(fabs(reference) >= MIN_NORMAL32 && fabs(reference) < 0x1p128)) return;
  uint32_t exponent = (result >> 23) & 0xFF;
  bound_checks++;
  if (exponent == 0 || exponent == 0xFF || fabs((double)to_float(result) - reference) > TABLE_BOUND * fabs(reference))
    bound_failures++;
}

static const uint32_t ONE = 0x3F800000u, HALF = 0x3F000000u, R2 = 0x3EC00000u, R3 = 0x3EA00000u,
                      SIXTH = 0x3E2AAAABu, INV_LN2_64 = 0x42B8AA3Bu, SHIFTER = 0x4B400000u,
                      LN2_64_HI = 0x3C314000u, LN2_64_LO = 0x37485FDFu, EXP_HIGH = 0x42B20000u,
                      INV_127 = 0x3C010204u;

static uint32_t rcp(uint32_t x) {
  make_tables();
  x = flush_in(x);
  uint32_t s = x & 0x80000000u, ex = (x >> 23) & 0xFF;
  if (is_nan(x)) return CANONICAL_NAN32;
  if (ex == 0) return s | 0x7F800000u;
  if (ex == 0xFF) return s;
  uint32_t m = 0x3F800000u | (x & 0x7FFFFFu);
  uint32_t r0 = rcp_table[(x >> 16) & 127];
  uint32_t e = mul(m, r0);
  uint32_t d = sub(ONE, e);
  uint32_t q = add(d, ONE);
  q = mul(q, d);
  q = add(q, ONE);
  q = mul(q, d);
  uint32_t y = mul(r0, q);
  y = add(r0, y);
  uint32_t result = scale_pow2(y, 127 - (int)ex) | s;
  check_bound(result, 1.0 / (double)to_float(x));
  return result;
}

static uint32_t rsqrt(uint32_t x) {
  make_tables();
  x = flush_in(x);
  uint32_t ex = (x >> 23) & 0xFF;
  if (is_nan(x)) return CANONICAL_NAN32;
  if (ex == 0) return 0x7F800000u;
  if (x & 0x80000000u) return CANONICAL_NAN32;
  if (ex == 0xFF) return 0;
  int e = (int)ex - 127;
  int b = e & 1;
  uint32_t m2 = ((uint32_t)(127 + b) << 23) | (x & 0x7FFFFFu);
  uint32_t r0 = rsqrt_table[(b << 6) | ((x >> 17) & 63)];
  uint32_t a = mul(m2, r0);
  a = mul(a, r0);
  uint32_t d = sub(ONE, a);
  uint32_t q = mul(d, R3);
  q = add(q, R2);
  q = mul(q, d);
  q = add(q, HALF);
  q = mul(q, d);
  uint32_t y = mul(r0, q);
  y = add(r0, y);
  uint32_t result = scale_pow2(y, -((e - b) / 2));
  check_bound(result, 1.0 / sqrt((double)to_float(x)));
  return result;
}

static uint32_t fexp(uint32_t x) {
  make_tables();
  x = flush_in(x);
  if (is_nan(x)) return CANONICAL_NAN32;
  if ((x & 0x7FFFFFFFu) >= EXP_HIGH) return (x & 0x80000000u) ? 0u : 0x7F800000u;
  uint32_t t = mul(x, INV_LN2_64);
  uint32_t a = add(t, SHIFTER);
  uint32_t nf = sub(a, SHIFTER);
  int n = (int)to_float(nf);
  uint32_t h = mul(nf, LN2_64_HI);
  uint32_t r = sub(x, h);
  uint32_t l = mul(nf, LN2_64_LO);
  r = sub(r, l);
  uint32_t q = mul(r, SIXTH);
  q = add(q, HALF);
  q = mul(q, r);
  q = add(q, ONE);
  q = mul(q, r);
  int j = ((n % 64) + 64) % 64;
  int k = (n - j) / 64;
  uint32_t y = mul(exp_table[j], q);
  y = add(exp_table[j], y);
  uint32_t result = scale_pow2(y, k);
  check_bound(result, exp((double)to_float(x)));
  return result;
}

/* Layout helpers */
static uint32_t row32(uint32_t base, unsigned row, unsigned token) {
  return memory[(base + row) % TB_WORDS][token];
}

static void put32(uint32_t base, unsigned row, unsigned token, uint32_t value) {
  memory[(base + row) % TB_WORDS][token] = value;
}

static uint8_t get_byte(uint32_t word, unsigned byte) {
  return (uint8_t)(memory[word % TB_WORDS][byte / 4] >> (8 * (byte % 4)));
}

static void put_byte(uint32_t word, unsigned byte, uint8_t value) {
  uint32_t *slot = &memory[word % TB_WORDS][byte / 4];
  unsigned shift = 8 * (byte % 4);
  *slot = (*slot & ~(0xFFu << shift)) | ((uint32_t)value << shift);
}

static void clear_word(uint32_t word) { memset(memory[word % TB_WORDS], 0, sizeof memory[0]); }

static void combine(uint32_t p[16], uint32_t *sum) {
  for (int i = 0; i < 8; i++) p[i] = add(p[i], p[i + 8]);
  for (int i = 0; i < 4; i++) p[i] = add(p[i], p[i + 4]);
  for (int i = 0; i < 2; i++) p[i] = add(p[i], p[i + 2]);
  *sum = add(p[0], p[1]);
}

/* DPI interface */
#ifdef __cplusplus
extern "C" {
#endif

void vec_model_write(int address, const uint32_t *word) {
  memcpy(memory[address % TB_WORDS], word, sizeof memory[0]);
}

void vec_model_read(int address, uint32_t *word) {
  memcpy(word, memory[address % TB_WORDS], sizeof memory[0]);
}

int vec_model_bound_failures(void) { return (int)bound_failures; }
int vec_model_bound_checks(void) { return (int)bound_checks; }

void vec_model_run(int function, int src_a, int src_b, int dest, int count, int imm, int elem,
                   long long position, long long floor_position, int capacity) {
  uint32_t k = (uint32_t)count, immediate = (uint32_t)imm;
  static uint32_t out[TB_WORDS][WORD_INTS];
  switch (function) {
    case F_RMSNORM: {
      uint32_t factor[8];
      for (unsigned t = 0; t < 8; t++) {
        uint32_t p[16] = {0}, sum;
        for (unsigned c = 0; c < k; c++) {
          uint32_t x = row32(src_a, c, t);
          p[c % 16] = add(p[c % 16], mul(x, x));
        }
        combine(p, &sum);
        uint32_t kinv = rcp(to_bits((float)k));
        uint32_t ms = mul(sum, kinv);
        ms = add(ms, immediate);
        factor[t] = rsqrt(ms);
      }
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) {
          uint32_t gamma = memory[(src_b + c / 8) % TB_WORDS][c % 8];
          out[c][t] = mul(mul(row32(src_a, c, t), factor[t]), gamma);
        }
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) put32(dest, c, t, out[c][t]);
      break;
    }
    case F_ROPE: {
      unsigned head = immediate & 0x1FF;
      for (unsigned c = 0; c < k; c += 2)
        for (unsigned t = 0; t < 8; t++) {
          unsigned f = (c % head) / 2;
          uint32_t x0 = row32(src_a, c, t), x1 = row32(src_a, c + 1, t);
          uint32_t cs = row32(src_b, f, t), sn = row32(src_b, head / 2 + f, t);
          out[c][t] = sub(mul(x0, cs), mul(x1, sn));
          out[c + 1][t] = add(mul(x0, sn), mul(x1, cs));
        }
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) put32(dest, c, t, out[c][t]);
      break;
    }
    case F_SWIGLU:
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) {
          uint32_t g = row32(src_a, c, t), u = row32(src_b, c, t);
          uint32_t e = fexp(g ^ 0x80000000u);
          uint32_t s = rcp(add(ONE, e));
          out[c][t] = mul(mul(g, s), u);
        }
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) put32(dest, c, t, out[c][t]);
      break;
    case F_SOFTMAX: {
      long long w = capacity - 16;
      long long start = position - w + 1 > floor_position ? position - w + 1 : floor_position;
      for (unsigned t = 0; t < 8; t++) {
        long long p = position + t;
        long long low = p - w + 1 > floor_position ? p - w + 1 : floor_position;
        uint32_t m = 0xFF800000u, part[16] = {0}, sum;
        for (unsigned r = 0; r < k; r++) {
          long long q = start + r;
          if (q >= low && q <= p) m = max_select(m, mul(row32(src_a, r, t), immediate));
        }
        for (unsigned r = 0; r < k; r++) {
          long long q = start + r;
          uint32_t e = 0;
          if (q >= low && q <= p) e = fexp(sub(mul(row32(src_a, r, t), immediate), m));
          out[r][t] = e;
          part[(unsigned)(q & 15)] = add(part[(unsigned)(q & 15)], e);
        }
        combine(part, &sum);
        uint32_t inv = rcp(sum);
        for (unsigned r = 0; r < k; r++) out[r][t] = mul(out[r][t], inv);
      }
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) put32(dest, c, t, out[c][t]);
      break;
    }
    case F_ADD:
    case F_SCALE:
    case F_TOFP32:
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) {
          if (function == F_ADD) out[c][t] = add(row32(src_a, c, t), row32(src_b, c, t));
          else if (function == F_SCALE) out[c][t] = mul(row32(src_a, c, t), immediate);
          else {
            uint32_t word = src_a + c / 2;
            uint16_t h = (uint16_t)(get_byte(word, 16 * (c % 2) + 2 * t) |
                                    (get_byte(word, 16 * (c % 2) + 2 * t + 1) << 8));
            out[c][t] = fp32_of_fp16(h);
          }
        }
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) put32(dest, c, t, out[c][t]);
      break;
    case F_TOFP16: {
      unsigned words = (k + 1) / 2;
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) {
          uint16_t h = fp16_of_fp32(row32(src_a, c, t));
          out[c][t] = h;
        }
      for (unsigned w2 = 0; w2 < words; w2++) clear_word(dest + w2);
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) {
          put_byte(dest + c / 2, 16 * (c % 2) + 2 * t, (uint8_t)out[c][t]);
          put_byte(dest + c / 2, 16 * (c % 2) + 2 * t + 1, (uint8_t)(out[c][t] >> 8));
        }
      break;
    }
    case F_QUANTIZE:
    case F_REQUANT: {
      unsigned words = (k + 3) / 4;
      uint32_t inv[8];
      uint16_t scale[8];
      for (unsigned t = 0; t < 8; t++) {
        if (function == F_REQUANT) { inv[t] = immediate; continue; }
        uint32_t amax = 0;
        for (unsigned c = 0; c < k; c++) amax = max_select(amax, row32(src_a, c, t) & 0x7FFFFFFFu);
        uint32_t sc = mul(amax, INV_127);
        scale[t] = fp16_of_fp32(sc);
        inv[t] = rcp(fp32_of_fp16(scale[t]));
      }
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) out[c][t] = (uint8_t)int8_of_fp32(mul(row32(src_a, c, t), inv[t]));
      for (unsigned w2 = 0; w2 < words; w2++) clear_word(dest + w2);
      for (unsigned c = 0; c < k; c++)
        for (unsigned t = 0; t < 8; t++) put_byte(dest + c / 4, 8 * (c % 4) + t, (uint8_t)out[c][t]);
      if (function == F_QUANTIZE) {
        clear_word(dest + words);
        for (unsigned t = 0; t < 8; t++) {
          put_byte(dest + words, 2 * t, (uint8_t)scale[t]);
          put_byte(dest + words, 2 * t + 1, (uint8_t)(scale[t] >> 8));
        }
      }
      break;
    }
    case F_TRANSPOSE:
    case F_COPY: {
      unsigned size = elem == E_INT8 ? 1 : elem == E_FP16 ? 2 : 4;
      unsigned rows_per_word = 32 / (8 * size);
      unsigned channel_words = (k + rows_per_word - 1) / rows_per_word;
      unsigned token_words = (k * size + 31) / 32;
      static uint8_t element[8][TB_WORDS * 32];
      if (function == F_COPY) {
        for (unsigned w2 = 0; w2 < channel_words; w2++) memcpy(out[w2], memory[(src_a + w2) % TB_WORDS], 32);
        for (unsigned w2 = 0; w2 < channel_words; w2++) memcpy(memory[(dest + w2) % TB_WORDS], out[w2], 32);
        break;
      }
      if ((immediate & 1) == 0) {
        for (unsigned t = 0; t < 8; t++)
          for (unsigned c = 0; c < k; c++)
            for (unsigned b = 0; b < size; b++)
              element[t][c * size + b] = get_byte(src_a + t * token_words + (c * size + b) / 32, (c * size + b) % 32);
        for (unsigned w2 = 0; w2 < channel_words; w2++) clear_word(dest + w2);
        for (unsigned c = 0; c < k; c++)
          for (unsigned t = 0; t < 8; t++)
            for (unsigned b = 0; b < size; b++)
              put_byte(dest + c / rows_per_word, (c % rows_per_word) * 8 * size + t * size + b, element[t][c * size + b]);
      } else {
        for (unsigned c = 0; c < k; c++)
          for (unsigned t = 0; t < 8; t++)
            for (unsigned b = 0; b < size; b++)
              element[t][c * size + b] = get_byte(src_a + c / rows_per_word, (c % rows_per_word) * 8 * size + t * size + b);
        for (unsigned t = 0; t < 8; t++) {
          for (unsigned w2 = 0; w2 < token_words; w2++) clear_word(dest + t * token_words + w2);
          for (unsigned c = 0; c < k; c++)
            for (unsigned b = 0; b < size; b++)
              put_byte(dest + t * token_words + (c * size + b) / 32, (c * size + b) % 32, element[t][c * size + b]);
        }
      }
      break;
    }
    default:
      break;
  }
}

#ifdef __cplusplus
}
#endif
