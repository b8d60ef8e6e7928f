#include "dgf_test.h"

#define SIZE 16
#define SCALE 256.0

static double a[SIZE][SIZE];
static double b[SIZE][SIZE];
static double c[SIZE][SIZE];
static int64_t a_int[SIZE][SIZE];
static int64_t b_int[SIZE][SIZE];

/*
 * Elements are integers below 2^15 divided by 256, so every product and
 * partial sum fits in 53 bits and the double result is exact. The integer
 * product scaled by 2^16 must then match every element bit for bit.
 */
static void fill(uint32_t seed) {
  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j++) {
      seed = seed * 1664525u + 1013904223u;
      a_int[i][j] = (int64_t)(seed >> 17) - (1 << 14);
      seed = seed * 1664525u + 1013904223u;
      b_int[i][j] = (int64_t)(seed >> 17) - (1 << 14);
      a[i][j] = (double)a_int[i][j] / SCALE;
      b[i][j] = (double)b_int[i][j] / SCALE;
    }
}

__attribute__((noinline)) static void multiply(void) {
  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j += 2) {
      double sum0 = 0.0;
      double sum1 = 0.0;
      for (int k = 0; k < SIZE; k++) {
        sum0 = __builtin_fma(a[i][k], b[k][j], sum0);
        sum1 = __builtin_fma(a[i][k], b[k][j + 1], sum1);
      }
      c[i][j] = sum0;
      c[i][j + 1] = sum1;
    }
}

static int check(void) {
  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j++) {
      int64_t expected = 0;
      for (int k = 0; k < SIZE; k++) expected += a_int[i][k] * b_int[k][j];
      int64_t seen = (int64_t)(c[i][j] * (SCALE * SCALE));
      if (seen != expected) return 1;
    }
  return 0;
}

/*
 * fma rounds once: (1 + 2^-30)(1 - 2^-30) - 1 is exactly -2^-60, where a
 * separate multiply and add give zero.
 */
static int check_single_rounding(void) {
  volatile double left = 1.0 + 0x1p-30;
  volatile double right = 1.0 - 0x1p-30;
  volatile double addend = -1.0;
  double result = __builtin_fma(left, right, addend);
  if (result != -0x1p-60) return 1;
  return 0;
}

int main(void) {
  if (check_single_rounding()) return 1;

  fill(5);
  multiply();
  if (check()) return 2;

  fill(6);
  dgf_mark_t start = dgf_mark();
  multiply();
  double corner = c[SIZE - 1][SIZE - 1];
  DGF_KEEP(corner);
  dgf_perf_since(start);
  if (check()) return 3;
  return 0;
}
