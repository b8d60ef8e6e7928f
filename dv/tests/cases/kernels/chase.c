#include "dgf_test.h"

#define COUNT 512
#define STEPS 8192

static void *ring[COUNT] __attribute__((aligned(4096)));

/* Sattolo's shuffle gives one cycle through all 512 slots of the 4 KiB page */
static void build(uint32_t seed) {
  uint16_t order[COUNT];
  for (int i = 0; i < COUNT; i++) order[i] = (uint16_t)i;
  for (int i = COUNT - 1; i > 0; i--) {
    seed = seed * 1664525u + 1013904223u;
    int j = (int)((seed >> 8) % (uint32_t)i);
    uint16_t swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  for (int i = 0; i < COUNT; i++) ring[i] = &ring[order[i]];
}

__attribute__((noinline)) static void **chase(void **slot, int steps) {
  for (int i = 0; i < steps; i += 8) {
    slot = (void **)*slot;
    slot = (void **)*slot;
    slot = (void **)*slot;
    slot = (void **)*slot;
    slot = (void **)*slot;
    slot = (void **)*slot;
    slot = (void **)*slot;
    slot = (void **)*slot;
  }
  return slot;
}

/* the ring must come back to its start after exactly COUNT steps */
static int cycle_length(void **first) {
  void **slot = first;
  int length = 0;
  do {
    slot = (void **)*slot;
    length++;
  } while (slot != first && length <= COUNT);
  return length;
}

int main(void) {
  build(19);
  if (cycle_length(&ring[0]) != COUNT) return 1;

  void **cold = chase(&ring[0], STEPS);
  dgf_mark_t start = dgf_mark();
  void **warm = chase(&ring[0], STEPS);
  DGF_KEEP(warm);
  dgf_perf_since(start);

  /* STEPS is a multiple of COUNT */
  if (cold != &ring[0]) return 2;
  if (warm != &ring[0]) return 3;
  return 0;
}
