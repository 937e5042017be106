/* Reference of the sampling generator and noise for the testbenches, written from the
 * sampling section of the numerics. Also runs alone as a scan of every 32-bit word. */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NOISE_ROWS 384
#define C0_FRACTION 30
#define C1_FRACTION 20
#define C2_FRACTION 12

static const int rotations[8] = {13, 15, 26, 6, 17, 29, 16, 24};
static int64_t table[NOISE_ROWS][3];
static int table_ready;
static const int64_t ln2_fixed = 744261118; /* rhu(ln 2 x 2^30) */

static int64_t rhu(double value, int fraction) { return (int64_t)floor(ldexp(value, fraction) + 0.5); }

static void table_init(void) {
  if (table_ready) return;
  for (int i = 0; i < 256; i++) {
    double a = (i + 0.5) / 256;
    table[i][0] = rhu(log1p(a), C0_FRACTION);
    table[i][1] = rhu(1.0 / (1.0 + a), C1_FRACTION);
    table[i][2] = rhu(-0.5 / ((1.0 + a) * (1.0 + a)), C2_FRACTION);
  }
  for (int i = 0; i < 128; i++) {
    double a = (i + 0.5) / 256;
    double l = -log1p(-a);
    double lp = 1.0 / (1.0 - a);
    table[256 + i][0] = rhu(log(l) - log(a), C0_FRACTION);
    table[256 + i][1] = rhu(lp / l - 1.0 / a, C1_FRACTION);
    table[256 + i][2] = rhu(0.5 * (lp * lp / l - (lp / l) * (lp / l) + 1.0 / (a * a)), C2_FRACTION);
  }
  table_ready = 1;
}

static uint32_t rotl(uint32_t x, int r) { return (x << r) | (x >> (32 - r)); }

void sample_threefry(uint32_t c0, uint32_t c1, uint32_t k0, uint32_t k1, uint32_t *y0,
                     uint32_t *y1) {
  uint32_t k[3] = {k0, k1, 0x1BD11BDAu ^ k0 ^ k1};
  uint32_t x0 = c0 + k0, x1 = c1 + k1;
  for (int r = 0; r < 20; r++) {
    x0 += x1;
    x1 = rotl(x1, rotations[r % 8]);
    x1 ^= x0;
    if (r % 4 == 3) {
      uint32_t s = (uint32_t)(r + 1) / 4;
      x0 += k[s % 3];
      x1 += k[(s + 1) % 3] + s;
    }
  }
  *y0 = x0;
  *y1 = x1;
}

/* Floor shifts of signed values, as the numerics define them */
static int64_t shr(int64_t a, int k) { return a >= 0 ? a >> k : -((-a + (((int64_t)1 << k) - 1)) >> k); }

static int lead(uint64_t x) { return 63 - __builtin_clzll(x); }

static int64_t segment(int row, int64_t d) {
  int64_t t1 = table[row][1] + shr(table[row][2] * shr(d, 9), 14);
  return table[row][0] + shr((t1 >> 2) * shr(d, 4), 15);
}

/* G in units of 2^-30 */
int64_t sample_noise_fixed(uint32_t w) {
  table_init();
  int high = w >> 31;
  uint64_t s = high ? (~w & 0x7FFFFFFFu) : w;
  uint64_t m = 2 * s + 1;
  int e = lead(m);
  int64_t f = (int64_t)((m << (31 - e)) & 0x7FFFFFFFu);
  int64_t l = (33 - e) * ln2_fixed - segment((int)(f >> 23), (f & 0x7FFFFF) - (1 << 22));
  if (high) {
    int64_t d = shr((int64_t)(m & 0x1FFFFFF) - (1 << 24), 2);
    return l - segment(256 + (int)(m >> 25), d);
  }
  int b = lead((uint64_t)l);
  int64_t g = b <= 31 ? (l << (31 - b)) & 0x7FFFFFFF : (l >> (b - 31)) & 0x7FFFFFFF;
  return -((b - 30) * ln2_fixed + segment((int)(g >> 23), (g & 0x7FFFFF) - (1 << 22)));
}

uint32_t sample_noise_fp32(uint32_t w) {
  float value = (float)ldexp((double)sample_noise_fixed(w), -30);
  uint32_t bits;
  memcpy(&bits, &value, 4);
  return bits;
}

double sample_noise_exact(uint32_t w) {
  double u = (w + 0.5) * 0x1p-32;
  double y = (w >> 31) ? -log1p(-(1.0 - u)) : -log(u);
  return -log(y);
}

#ifdef __cplusplus
}
#endif

#ifdef SAMPLE_REF_SCAN
/* Largest error of the fixed-point G and of its FP32 value over every word */
int main(void) {
  uint32_t k[6][2] = {{0, 0}, {0xFFFFFFFFu, 0xFFFFFFFFu}, {0x13198a2eu, 0x03707344u}};
  uint32_t c[3][2] = {{0, 0}, {0xFFFFFFFFu, 0xFFFFFFFFu}, {0x243f6a88u, 0x85a308d3u}};
  uint32_t want[3][2] = {{0x6b200159u, 0x99ba4efeu}, {0x1cb996fcu, 0xbb002be7u},
                         {0xc4923a9cu, 0x483df7a0u}};
  int failed = 0;
  for (int i = 0; i < 3; i++) {
    uint32_t y0, y1;
    sample_threefry(c[i][0], c[i][1], k[i][0], k[i][1], &y0, &y1);
    if (y0 != want[i][0] || y1 != want[i][1]) failed = 1;
  }
  double worst_fixed = 0, worst_fp32 = 0;
  uint32_t at_fixed = 0, at_fp32 = 0;
  uint64_t w = 0;
  do {
    double exact = sample_noise_exact((uint32_t)w);
    int64_t fixed = sample_noise_fixed((uint32_t)w);
    double e1 = fabs(ldexp((double)fixed, -30) - exact);
    double e2 = fabs((double)(float)ldexp((double)fixed, -30) - exact);
    if (e1 > worst_fixed) { worst_fixed = e1; at_fixed = (uint32_t)w; }
    if (e2 > worst_fp32) { worst_fp32 = e2; at_fp32 = (uint32_t)w; }
    w++;
  } while (w < ((uint64_t)1 << 32));
  printf("threefry known answers: %s\n", failed ? "FAIL" : "pass");
  printf("fixed-point G: max error %.6g = 2^%.3f at w = 0x%08x\n", worst_fixed, log2(worst_fixed),
         at_fixed);
  printf("FP32 G: max error %.6g = 2^%.3f at w = 0x%08x\n", worst_fp32, log2(worst_fp32), at_fp32);
  return failed || worst_fp32 > 0x1p-18;
}
#endif
