#include "dgf_test.h"

#define BYTES (256 * 1024)
#define COUNT (BYTES / 8)
#define STEP 0x9e3779b97f4a7c15ull

static uint64_t array[COUNT] __attribute__((section(".noinit"), aligned(64)));

__attribute__((noinline)) static void fill(uint64_t *first) {
  uint64_t value = 0;
  for (int i = 0; i < COUNT; i += 8) {
    first[i + 0] = value;
    first[i + 1] = value + 1 * STEP;
    first[i + 2] = value + 2 * STEP;
    first[i + 3] = value + 3 * STEP;
    first[i + 4] = value + 4 * STEP;
    first[i + 5] = value + 5 * STEP;
    first[i + 6] = value + 6 * STEP;
    first[i + 7] = value + 7 * STEP;
    value += 8 * STEP;
  }
}

__attribute__((noinline)) static uint64_t sum(const uint64_t *first) {
  uint64_t sum0 = 0;
  uint64_t sum1 = 0;
  uint64_t sum2 = 0;
  uint64_t sum3 = 0;
  for (int i = 0; i < COUNT; i += 8) {
    sum0 += first[i + 0] + first[i + 4];
    sum1 += first[i + 1] + first[i + 5];
    sum2 += first[i + 2] + first[i + 6];
    sum3 += first[i + 3] + first[i + 7];
  }
  return sum0 + sum1 + sum2 + sum3;
}

int main(void) {
  /* element i holds i * STEP, so the sum is STEP * COUNT * (COUNT - 1) / 2 */
  uint64_t expected = STEP * ((uint64_t)COUNT * (COUNT - 1) / 2);

  fill(array);
  uint64_t cold = sum(array);
  dgf_mark_t start = dgf_mark();
  uint64_t warm = sum(array);
  DGF_KEEP(warm);
  dgf_perf_since(start);

  if (cold != expected) return 1;
  if (warm != expected) return 2;
  return 0;
}
