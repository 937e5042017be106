/* Expected values of the vector unit, written from the vector numerics in C float */
#include <math.h>
#include <stdint.h>
#include <string.h>

#define TB_WORDS 4096
#define WORD_INTS 8
#define CANONICAL_NAN32 0x7FC00000u
#define CANONICAL_NAN16 0x7E00u
#define MIN_NORMAL32 0x1p-126
#define TABLE_BOUND 0x1p-23

enum { F_RMSNORM, F_ROPE, F_SWIGLU, F_SOFTMAX, F_ADD, F_QUANTIZE, F_REQUANT, F_TOFP16, F_TOFP32,
       F_TRANSPOSE, F_COPY, F_SCALE };
enum { E_INT8, E_FP16, E_FP32 };

static uint32_t memory[TB_WORDS][WORD_INTS];
static int tables_ready;
static long bound_failures, bound_checks;

/* Inputs and results of each table function seen so far, for the sweep checks */
enum { T_EXP, T_RCP, T_RSQRT, TABLE_FUNCTIONS };
enum { K_NAN, K_POS_INF, K_NEG_INF, K_POS_ZERO, K_NEG_ZERO, K_POS_SUBNORMAL, K_NEG_SUBNORMAL,
       K_POS_NORMAL, K_NEG_NORMAL, K_GAVE_INF, K_GAVE_ZERO, K_GAVE_MIN_NORMAL, KINDS };
static long seen[TABLE_FUNCTIONS][KINDS];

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

static uint32_t max_key(uint32_t b) {
  b = flush_in(b);
  return (b & 0x80000000u) ? ~b : (b | 0x80000000u);
}

static uint32_t max_select(uint32_t running, uint32_t value) {
  value = flush_in(value);
  return max_key(value) > max_key(running) ? value : running;
}

/* Fixed-point tables, rhu() of their formulas in double (no entry is near a tie) */
static uint32_t rcp_table[128], rsqrt_table[128];
static uint64_t exp_table[64], exp_inv_ln2, exp_c1, exp_c2, exp_c3;

static uint64_t round_half_up(double v) { return (uint64_t)floor(v + 0.5); }

static void make_tables(void) {
  if (tables_ready) return;
  const double step = log(2.0) / 64.0;
  for (int i = 0; i < 128; i++) {
    rcp_table[i] = (uint32_t)round_half_up(131072.0 / (257.0 + 2.0 * i));
    int b = i >> 6, j = i & 63;
    rsqrt_table[i] = (uint32_t)round_half_up(1024.0 / sqrt(ldexp((129.0 + 2.0 * j) / 128.0, b)));
  }
  for (int j = 0; j < 64; j++) exp_table[j] = round_half_up(ldexp(exp2(j / 64.0), 30));
  exp_inv_ln2 = round_half_up(ldexp(1.0 / step, 29));
  exp_c1 = round_half_up(ldexp(step, 31));
  exp_c2 = round_half_up(ldexp(step * step / 2.0, 28));
  exp_c3 = round_half_up(ldexp(step * step * step / 6.0, 27));
  tables_ready = 1;
}

/* Signed shifts written out, so nothing rests on how the compiler shifts a negative value */
static int64_t shift_down(int64_t a, int k) {
  if (a >= 0) return a >> k;
  return -(int64_t)((((uint64_t)(-a)) + (((uint64_t)1 << k) - 1)) >> k);
}

/* Rounds value x 2^(k - frac) once to FP32 */
static uint32_t round_once(uint64_t value, int frac, int k, uint32_t sign) {
  int top = 63 - __builtin_clzll(value);
  int drop = top - 23;
  int field = k - frac + top + 127;
  uint64_t mant = (value + ((uint64_t)1 << (drop - 1))) >> drop;
  if (mant >> 24) {
    mant >>= 1;
    field++;
  }
  if (field >= 255) return sign | 0x7F800000u;
  if (field <= 0) return sign;
  return sign | ((uint32_t)field << 23) | ((uint32_t)mant & 0x7FFFFFu);
}

static void count_input(int function, uint32_t x) {
  uint32_t s = x >> 31, ex = (x >> 23) & 0xFF, frac = x & 0x7FFFFFu;
  int kind;
  if (ex == 0xFF) kind = frac ? K_NAN : (s ? K_NEG_INF : K_POS_INF);
  else if (ex == 0) kind = frac ? (s ? K_NEG_SUBNORMAL : K_POS_SUBNORMAL) : (s ? K_NEG_ZERO : K_POS_ZERO);
  else kind = s ? K_NEG_NORMAL : K_POS_NORMAL;
  seen[function][kind]++;
}

static uint32_t count_result(int function, uint32_t result) {
  uint32_t magnitude = result & 0x7FFFFFFFu;
  if (magnitude == 0x7F800000u) seen[function][K_GAVE_INF]++;
  if (magnitude == 0) seen[function][K_GAVE_ZERO]++;
  if (magnitude == 0x00800000u) seen[function][K_GAVE_MIN_NORMAL]++;
  return result;
}

static void check_bound(uint32_t result, double reference) {
  if (!(fabs(reference) >= MIN_NORMAL32 && fabs(reference) < 0x1p128)) return;
  uint32_t exponent = (result >> 23) & 0xFF;
  bound_checks++;
  if (exponent == 0 || exponent == 0xFF ||
      fabs((double)to_float(result) - reference) > TABLE_BOUND * fabs(reference))
    bound_failures++;
}

static const uint32_t ONE = 0x3F800000u, EXP_HIGH = 0x42B20000u, INV_127 = 0x3C010204u;

static uint32_t rcp(uint32_t x) {
  make_tables();
  count_input(T_RCP, x);
  x = flush_in(x);
  uint32_t s = x & 0x80000000u, ex = (x >> 23) & 0xFF, frac = x & 0x7FFFFFu;
  if (is_nan(x)) return CANONICAL_NAN32;
  if (ex == 0) return s | 0x7F800000u;
  if (ex == 0xFF) return s;
  int64_t m = (int64_t)(0x800000u | frac);
  int64_t r0 = rcp_table[frac >> 16];
  int64_t d = ((int64_t)1 << 32) - m * r0;
  int64_t d10 = shift_down(d, 10);
  int64_t q2 = d10 * d10;
  int64_t q3 = shift_down(q2, 18) * shift_down(d, 16);
  int64_t series = ((int64_t)1 << 30) + shift_down(d, 2) + shift_down(q2, 14) + shift_down(q3, 12);
  uint32_t result = round_once((uint64_t)(r0 * series), 39, 127 - (int)ex, s);
  check_bound(result, 1.0 / (double)to_float(x));
  return count_result(T_RCP, result);
}

static uint32_t rsqrt(uint32_t x) {
  make_tables();
  count_input(T_RSQRT, x);
  x = flush_in(x);
  uint32_t ex = (x >> 23) & 0xFF, frac = x & 0x7FFFFFu;
  if (is_nan(x)) return CANONICAL_NAN32;
  if (ex == 0) return 0x7F800000u;
  if (x & 0x80000000u) return CANONICAL_NAN32;
  if (ex == 0xFF) return 0;
  int e = (int)ex - 127;
  int b = e & 1;
  int64_t m2 = (int64_t)(0x800000u | frac) << b;
  int64_t r0 = rsqrt_table[(b << 6) | (frac >> 17)];
  int64_t d = ((int64_t)1 << 43) - m2 * r0 * r0;
  int64_t d21 = shift_down(d, 21);
  int64_t q2 = d21 * d21;
  int64_t q3 = shift_down(q2, 18) * shift_down(d, 27);
  int64_t series = ((int64_t)1 << 30) + shift_down(d, 14) + shift_down(3 * q2, 17) +
                   shift_down(5 * q3, 16);
  uint32_t result = round_once((uint64_t)(r0 * series), 40, -((e - b) / 2), 0);
  check_bound(result, 1.0 / sqrt((double)to_float(x)));
  return count_result(T_RSQRT, result);
}

static uint32_t fexp(uint32_t x) {
  make_tables();
  count_input(T_EXP, x);
  x = flush_in(x);
  if (is_nan(x)) return CANONICAL_NAN32;
  if ((x & 0x7FFFFFFFu) >= EXP_HIGH) return (x & 0x80000000u) ? 0u : 0x7F800000u;
  uint32_t ex = (x >> 23) & 0xFF;
  int64_t a = 0;
  if (ex != 0) {
    int down = 28 - ((int)ex - 127);
    uint64_t product = (uint64_t)(0x800000u | (x & 0x7FFFFFu)) * exp_inv_ln2;
    if (down < 60) a = (int64_t)(product >> down);
  }
  int64_t t = (x & 0x80000000u) ? -a : a;
  int64_t n = shift_down(t + ((int64_t)1 << 23), 24);
  int64_t u = t - n * ((int64_t)1 << 24);
  int64_t u8 = shift_down(u, 8), u14 = shift_down(u, 14);
  int64_t p = shift_down(u * (int64_t)exp_c1, 26) + shift_down(u8 * u8 * (int64_t)exp_c2, 31) +
              shift_down(u14 * u14 * u14 * (int64_t)exp_c3, 28);
  int64_t tj = (int64_t)exp_table[n & 63];
  int64_t y = tj + shift_down((tj >> 9) * p, 20);
  uint32_t result = round_once((uint64_t)y, 30, (int)shift_down(n, 6), 0);
  check_bound(result, exp((double)to_float(x)));
  return count_result(T_EXP, result);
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

/* Step region of the next SOFTMAX, taken by one vec_model_run only. Lane t is at position
   base + lane[t], region slot base + j holds position base + slot[j], and lane t keeps region
   slot j where bit j of visible[t] is set. */
static int region_ready;
static int region_tokens;
static long long region_base;
static unsigned region_lane[8], region_slot[8], region_visible[8];

static void softmax_region(int src_a, unsigned k, uint32_t scale, long long floor_position,
                           int capacity, uint32_t out[][WORD_INTS]) {
  long long w = capacity - 16, base = region_base;
  long long lowest = base + region_lane[0];
  for (int i = 1; i < region_tokens; i++)
    if (base + region_lane[i] < lowest) lowest = base + region_lane[i];
  long long start = lowest - w + 1 > floor_position ? lowest - w + 1 : floor_position;
  for (unsigned t = 0; t < 8; t++) {
    long long p = base + region_lane[t];
    long long low = p - w + 1 > floor_position ? p - w + 1 : floor_position;
    long long first = start < base ? start : base;
    uint32_t m = 0xFF800000u, part[16] = {0}, sum;
    static long long position[TB_WORDS];
    static int kept[TB_WORDS];

    /* Row r is slot start + r: below the base it holds its own position, in the region the
       position of its slot, and from base + 8 on it is kept by no lane */
    for (unsigned r = 0; r < k; r++) {
      long long s = start + (long long)r;
      position[r] = s;
      if (s < base) {
        kept[r] = s >= low;
      } else if (s < base + 8) {
        position[r] = base + region_slot[s - base];
        kept[r] = (region_visible[t] >> (s - base)) & 1;
      } else {
        kept[r] = 0;
      }
      if (kept[r]) m = max_select(m, mul(row32(src_a, r, t), scale));
    }
    for (unsigned r = 0; r < k; r++)
      out[r][t] = kept[r] ? fexp(sub(mul(row32(src_a, r, t), scale), m)) : 0;

    /* One term per position in increasing position, the kept row of that position (the last
       one in slot order if a lane keeps more) or +0 */
    for (long long q = first; q < base + 8; q++) {
      uint32_t term = 0;
      for (unsigned r = 0; r < k; r++)
        if (kept[r] && position[r] == q) term = out[r][t];
      part[(unsigned)(q & 15)] = add(part[(unsigned)(q & 15)], term);
    }
    combine(part, &sum);
    uint32_t inv = rcp(sum);
    for (unsigned r = 0; r < k; r++) out[r][t] = mul(out[r][t], inv);
  }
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

/* function: 0 exp, 1 rcp, 2 rsqrt */
int vec_model_table_seen(int function, int kind) {
  if (function < 0 || function >= TABLE_FUNCTIONS || kind < 0 || kind >= KINDS) return 0;
  return seen[function][kind] > 0x7FFFFFFF ? 0x7FFFFFFF : (int)seen[function][kind];
}

unsigned vec_model_table_function(int function, unsigned x) {
  if (function == T_EXP) return fexp(x);
  if (function == T_RCP) return rcp(x);
  return rsqrt(x);
}

void vec_model_table_sweep(int function, const uint32_t *in, uint32_t *out, long count) {
  for (long i = 0; i < count; i++) out[i] = vec_model_table_function(function, in[i]);
}

/* table: 0 RCP, 1 RSQRT, 2 EXP, 3 the constants INV_LN2, C1, C2, C3 */
unsigned long long vec_model_table_entry(int table, int index) {
  make_tables();
  if (table == 0) return rcp_table[index & 127];
  if (table == 1) return rsqrt_table[index & 127];
  if (table == 2) return exp_table[index & 63];
  unsigned long long constants[4] = {exp_inv_ln2, exp_c1, exp_c2, exp_c3};
  return constants[index & 3];
}

/* Region of the next SOFTMAX: three bits per lane or slot offset, eight visibility bits per lane */
void vec_model_region(int tokens, long long base, int lane_offsets, int slot_offsets,
                      long long visible) {
  region_ready = 1;
  region_tokens = tokens < 1 ? 1 : tokens > 8 ? 8 : tokens;
  region_base = base;
  for (int i = 0; i < 8; i++) {
    region_lane[i] = ((unsigned)lane_offsets >> (3 * i)) & 7;
    region_slot[i] = ((unsigned)slot_offsets >> (3 * i)) & 7;
    region_visible[i] = (unsigned)((unsigned long long)visible >> (8 * i)) & 0xFF;
  }
}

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
      if (region_ready) {
        softmax_region(src_a, k, immediate, floor_position, capacity, out);
        region_ready = 0;
        for (unsigned c = 0; c < k; c++)
          for (unsigned t = 0; t < 8; t++) put32(dest, c, t, out[c][t]);
        break;
      }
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
