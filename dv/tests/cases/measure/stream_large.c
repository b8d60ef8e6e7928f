#include "dgf_test.h"

/* larger than the 512 KiB L2, so every line comes from memory */
#define BYTES (640 * 1024)
#define COUNT (BYTES / 8)
#define VALUE 0x0123456789abcdefull

static uint64_t array[COUNT] __attribute__((aligned(64))) = {[0 ... COUNT - 1] = VALUE};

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
  dgf_perf_report(0, 0);
  dgf_mark_t start = dgf_mark();
  uint64_t total = sum(array);
  DGF_KEEP(total);
  dgf_perf_since(start);

  if (total != VALUE * (uint64_t)COUNT) return 1;
  return 0;
}
