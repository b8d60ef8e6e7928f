#include "dgf_test.h"

#define LENGTH 1024
#define ALPHA 1.5f

static float x[LENGTH];
static float y[LENGTH];
static int32_t x_int[LENGTH];
static int32_t y_int[LENGTH];

typedef struct {
  float dot_xy;
  float dot_yy;
  float dot_xx;
  float norm_x;
  float norm_y;
  float cosine;
} result_t;

static result_t result;

/*
 * Elements are integers in [-32, 32) divided by 16, so after the update every
 * product and partial sum fits in 24 bits and each dot product is exact.
 */
static void fill(uint32_t seed) {
  for (int i = 0; i < LENGTH; i++) {
    seed = seed * 1103515245u + 12345u;
    x_int[i] = (int32_t)((seed >> 16) & 63) - 32;
    seed = seed * 1103515245u + 12345u;
    y_int[i] = (int32_t)((seed >> 16) & 63) - 32;
    x[i] = (float)x_int[i] / 16.0f;
    y[i] = (float)y_int[i] / 16.0f;
  }
}

__attribute__((noinline)) static void saxpy(float alpha, const float *in, float *out) {
  for (int i = 0; i < LENGTH; i++) out[i] = alpha * in[i] + out[i];
}

__attribute__((noinline)) static float dot(const float *left, const float *right) {
  float sum0 = 0.0f;
  float sum1 = 0.0f;
  float sum2 = 0.0f;
  float sum3 = 0.0f;
  for (int i = 0; i < LENGTH; i += 4) {
    sum0 += left[i + 0] * right[i + 0];
    sum1 += left[i + 1] * right[i + 1];
    sum2 += left[i + 2] * right[i + 2];
    sum3 += left[i + 3] * right[i + 3];
  }
  return (sum0 + sum1) + (sum2 + sum3);
}

/* the builtin would call sqrtf for errno on a negative operand */
static inline float square_root(float value) {
  float root;
  __asm__("fsqrt.s %0, %1" : "=f"(root) : "f"(value));
  return root;
}

__attribute__((noinline)) static void run(void) {
  saxpy(ALPHA, x, y);
  result.dot_xy = dot(x, y);
  result.dot_yy = dot(y, y);
  result.dot_xx = dot(x, x);
  result.norm_x = square_root(result.dot_xx);
  result.norm_y = square_root(result.dot_yy);
  result.cosine = result.dot_xy / (result.norm_x * result.norm_y);
}

static float neighbour(float value, int step) {
  uint32_t bits;
  __builtin_memcpy(&bits, &value, sizeof(bits));
  bits += step;
  __builtin_memcpy(&value, &bits, sizeof(bits));
  return value;
}

/*
 * Float products are exact in double, so the residual s - r * r is exact and
 * r is the rounded root exactly when the residual lies in (-r * down, r * up],
 * with down and up the gaps to the neighbouring floats.
 */
static int root_rounded(float square, float root) {
  if (!(root > 0.0f)) return 0;
  double down = (double)root - (double)neighbour(root, -1);
  double up = (double)neighbour(root, 1) - (double)root;
  double residual = (double)square - (double)root * (double)root;
  return residual > -(double)root * down && residual <= (double)root * up;
}

/* the residual n - q * d is exact in double, and a tie cannot occur */
static int quotient_rounded(float numerator, float denominator, float quotient) {
  if (numerator == 0.0f) return quotient == 0.0f;
  float magnitude = __builtin_fabsf(quotient);
  double down = (double)magnitude - (double)neighbour(magnitude, -1);
  double up = (double)neighbour(magnitude, 1) - (double)magnitude;
  double residual = (double)__builtin_fabsf(numerator) - (double)magnitude * (double)denominator;
  return residual > -(double)denominator * down / 2 && residual < (double)denominator * up / 2;
}

static int check(void) {
  int64_t dot_xy = 0;
  int64_t dot_yy = 0;
  int64_t dot_xx = 0;
  for (int i = 0; i < LENGTH; i++) {
    /* alpha * x + y in units of 1/32 */
    int64_t updated = 3 * x_int[i] + 2 * y_int[i];
    dot_xy += x_int[i] * updated;
    dot_yy += updated * updated;
    dot_xx += x_int[i] * x_int[i];
    if (y[i] * 32.0f != (float)updated) return 1;
  }
  if ((int64_t)(result.dot_xy * 512.0f) != dot_xy) return 2;
  if ((int64_t)(result.dot_yy * 1024.0f) != dot_yy) return 3;
  if ((int64_t)(result.dot_xx * 256.0f) != dot_xx) return 4;
  if (!root_rounded(result.dot_xx, result.norm_x)) return 5;
  if (!root_rounded(result.dot_yy, result.norm_y)) return 6;
  float denominator = result.norm_x * result.norm_y;
  if (!quotient_rounded(result.dot_xy, denominator, result.cosine)) return 7;
  if (__builtin_fabsf(result.cosine) > 1.0f) return 8;
  return 0;
}

int main(void) {
  fill(11);
  run();
  int failure = check();
  if (failure) return failure;

  fill(12);
  dgf_mark_t start = dgf_mark();
  run();
  float cosine = result.cosine;
  DGF_KEEP(cosine);
  dgf_perf_since(start);
  failure = check();
  if (failure) return 8 + failure;
  return 0;
}
