// Sampling noise of the numerics, a second implementation beside fn_sampling.py, with a scan of
// every 32-bit word against float64
#include <math.h>
#include <pthread.h>
#include <stdint.h>
#include <string.h>

#define NOISE_ROWS 384
#define LN2 744261118LL

static int64_t table[NOISE_ROWS][3];

static int64_t rhu(double value) { return (int64_t)floor(value + 0.5); }

void noise_scan_table(int64_t *out) {
  for (int i = 0; i < 256; i++) {
    double a = (i + 0.5) / 256;
    table[i][0] = rhu(1073741824.0 * log1p(a));
    table[i][1] = rhu(1048576.0 / (1 + a));
    table[i][2] = rhu(4096.0 * (-0.5 / ((1 + a) * (1 + a))));
  }
  for (int i = 256; i < NOISE_ROWS; i++) {
    double a = (i - 256 + 0.5) / 256;
    double l = -log1p(-a);
    double p = 1 / (1 - a);
    table[i][0] = rhu(1073741824.0 * (log(l) - log(a)));
    table[i][1] = rhu(1048576.0 * (p / l - 1 / a));
    table[i][2] = rhu(4096.0 * 0.5 * (p * p / l - (p / l) * (p / l) + 1 / (a * a)));
  }
  if (out) memcpy(out, table, sizeof(table));
}

// Arithmetic shifts of negative values are floors in GCC and Clang
static int64_t segment(int row, int64_t d) {
  int64_t t1 = table[row][1] + ((table[row][2] * (d >> 9)) >> 14);
  return table[row][0] + (((t1 >> 2) * (d >> 4)) >> 15);
}

static int lead(uint64_t a) { return 63 - __builtin_clzll(a); }

static int64_t noise_fixed(uint32_t w) {
  uint64_t s = w < 0x80000000u ? w : 0x7FFFFFFFu - (w - 0x80000000u);
  uint64_t m = 2 * s + 1;
  int e = lead(m);
  int64_t f = (int64_t)(m << (31 - e)) - (1LL << 31);
  int64_t big_l = (33 - e) * LN2 - segment((int)(f >> 23), (f & 0x7FFFFF) - (1 << 22));
  if (w >= 0x80000000u) {
    int64_t d = ((int64_t)(m & 0x1FFFFFF) - (1 << 24)) >> 2;
    return big_l - segment(256 + (int)(m >> 25), d);
  }
  int b = lead((uint64_t)big_l);
  int64_t g = b <= 31 ? big_l << (31 - b) : big_l >> (b - 31);
  g &= 0x7FFFFFFF;
  return -((b - 30) * LN2 + segment((int)(g >> 23), (g & 0x7FFFFF) - (1 << 22)));
}

static float noise_float(int64_t g) { return (float)((double)g * 0x1p-30); }

static double reference(uint32_t w) {
  double u = ((double)w + 0.5) * 0x1p-32;
  double y = w >= 0x80000000u ? -log1p(-(1.0 - u)) : -log(u);
  return -log(y);
}

// Results for given words, for the comparison with the Python model
void noise_scan_eval(const uint32_t *words, int64_t *fixed, uint32_t *bits, long count) {
  for (long i = 0; i < count; i++) {
    float value;
    fixed[i] = noise_fixed(words[i]);
    value = noise_float(fixed[i]);
    memcpy(&bits[i], &value, 4);
  }
}

// Scan of the words first to last: worst errors of the FP32 and the integer G against float64,
// with their words, and the count of FP32 results that are neither +0 nor normal
struct scan {
  uint64_t first;
  uint64_t last;
  double float_error;
  double fixed_error;
  uint32_t float_word;
  uint32_t fixed_word;
  uint64_t odd_results;
};

// Blocks of words keep the logarithms of the reference in loops that the compiler can vectorize.
// u is exact in double, so -ln u from log(u) is as accurate as -log1p(-t) near u = 1.
#define BLOCK 256

static void *scan_part(void *argument) {
  struct scan *part = argument;
  int64_t fixed[BLOCK];
  double exact[BLOCK];
  double float_error[BLOCK];
  double fixed_error[BLOCK];
  uint32_t raw[BLOCK];
  for (uint64_t start = part->first; start <= part->last; start += BLOCK) {
    int count = part->last - start + 1 < BLOCK ? (int)(part->last - start + 1) : BLOCK;
    double float_worst = -1, fixed_worst = -1;
    uint64_t odd = 0;
    for (int i = 0; i < count; i++) fixed[i] = noise_fixed((uint32_t)(start + i));
    for (int i = 0; i < count; i++) exact[i] = ((double)(start + i) + 0.5) * 0x1p-32;
    for (int i = 0; i < count; i++) exact[i] = -log(-log(exact[i]));
    for (int i = 0; i < count; i++) {
      float value = noise_float(fixed[i]);
      memcpy(&raw[i], &value, 4);
      float_error[i] = fabs((double)value - exact[i]);
      fixed_error[i] = fabs((double)fixed[i] * 0x1p-30 - exact[i]);
    }
    for (int i = 0; i < count; i++) {
      uint32_t field = (raw[i] >> 23) & 0xFF;
      odd += (field == 0 || field == 0xFF) && !(raw[i] == 0 && fixed[i] == 0);
      float_worst = float_error[i] > float_worst ? float_error[i] : float_worst;
      fixed_worst = fixed_error[i] > fixed_worst ? fixed_error[i] : fixed_worst;
    }
    part->odd_results += odd;
    // The words of a new worst error are looked up only in the block that holds it
    for (int i = 0; i < count && float_worst > part->float_error; i++) {
      if (float_error[i] == float_worst) {
        part->float_error = float_worst;
        part->float_word = (uint32_t)(start + i);
      }
    }
    for (int i = 0; i < count && fixed_worst > part->fixed_error; i++) {
      if (fixed_error[i] == fixed_worst) {
        part->fixed_error = fixed_worst;
        part->fixed_word = (uint32_t)(start + i);
      }
    }
  }
  return NULL;
}

// Every word from first to last over the given threads. out: FP32 error, its word, integer
// error, its word, and the count of results that are neither +0 nor normal.
int noise_scan_range(uint64_t first, uint64_t last, int threads, double *out) {
  struct scan parts[64];
  pthread_t ids[64];
  uint64_t size;
  if (threads < 1) threads = 1;
  if (threads > 64) threads = 64;
  size = (last - first + 1 + threads - 1) / threads;
  memset(parts, 0, sizeof(parts));
  for (int i = 0; i < threads; i++) {
    parts[i].first = first + i * size;
    parts[i].last = parts[i].first + size - 1 > last ? last : parts[i].first + size - 1;
    parts[i].float_error = -1;
    parts[i].fixed_error = -1;
    if (parts[i].first > last) parts[i].last = parts[i].first - 1;
    if (pthread_create(&ids[i], NULL, scan_part, &parts[i]) != 0) return -1;
  }
  memset(out, 0, 5 * sizeof(double));
  out[0] = out[2] = -1;
  for (int i = 0; i < threads; i++) {
    pthread_join(ids[i], NULL);
    if (parts[i].float_error > out[0]) {
      out[0] = parts[i].float_error;
      out[1] = parts[i].float_word;
    }
    if (parts[i].fixed_error > out[2]) {
      out[2] = parts[i].fixed_error;
      out[3] = parts[i].fixed_word;
    }
    out[4] += (double)parts[i].odd_results;
  }
  return 0;
}
