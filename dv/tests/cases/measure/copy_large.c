#include "dgf_test.h"

/* each buffer is larger than the 512 KiB L2 */
#define BYTES (640 * 1024)
#define COUNT (BYTES / 8)
#define SAMPLE_STRIDE (4096 / 8)

static uint64_t source[COUNT] __attribute__((aligned(64))) = {[0 ... COUNT - 1] = 0x5a5a0f0f3c3c9696ull};
static uint64_t target[COUNT] __attribute__((section(".noinit"), aligned(64)));

__attribute__((noinline)) static void copy(uint64_t *to, const uint64_t *from) {
  for (int i = 0; i < COUNT; i += 8) {
    uint64_t a = from[i + 0];
    uint64_t b = from[i + 1];
    uint64_t c = from[i + 2];
    uint64_t d = from[i + 3];
    uint64_t e = from[i + 4];
    uint64_t f = from[i + 5];
    uint64_t g = from[i + 6];
    uint64_t h = from[i + 7];
    to[i + 0] = a;
    to[i + 1] = b;
    to[i + 2] = c;
    to[i + 3] = d;
    to[i + 4] = e;
    to[i + 5] = f;
    to[i + 6] = g;
    to[i + 7] = h;
  }
}

int main(void) {
  /* the first report opens the memory model's byte count, the mark closes it */
  dgf_perf_report(0, 0);
  dgf_mark_t start = dgf_mark();
  copy(target, source);
  dgf_perf_since(start);

  for (int i = 0; i < COUNT; i += SAMPLE_STRIDE) {
    if (target[i] != source[i]) return 1;
    if (target[i + SAMPLE_STRIDE - 1] != source[i + SAMPLE_STRIDE - 1]) return 2;
  }
  return 0;
}
