/*
 * Runs on the core testbench only: the core performs misaligned loads and
 * stores to main memory in hardware, while Spike traps them.
 */
#include "dgf_test.h"

#define SPAN 64

/* a page boundary in the middle, with a line boundary before and after it */
static uint8_t area[8192] __attribute__((aligned(4096)));

static const int starts[] = {1, 3, 5, 7, 61, 62, 63, 4093, 4094, 4095, 4157, 4159};

static uint8_t pattern(int index) { return (uint8_t)(index * 37 + 11); }

static void reset_area(int first) {
  for (int i = 0; i < SPAN; i++) area[first + i] = pattern(first + i);
}

static uint64_t expected_bytes(int first, int size) {
  uint64_t value = 0;
  for (int i = size - 1; i >= 0; i--) value = (value << 8) | pattern(first + i);
  return value;
}

static int check_loads(int at) {
  uint8_t *p = area + at;
  uint64_t value;
  int64_t signed_value;

  __asm__ volatile("ld %0, 0(%1)" : "=r"(value) : "r"(p) : "memory");
  if (value != expected_bytes(at, 8)) return 1;
  __asm__ volatile("lwu %0, 0(%1)" : "=r"(value) : "r"(p) : "memory");
  if (value != expected_bytes(at, 4)) return 2;
  __asm__ volatile("lw %0, 0(%1)" : "=r"(signed_value) : "r"(p) : "memory");
  if (signed_value != (int32_t)expected_bytes(at, 4)) return 3;
  __asm__ volatile("lhu %0, 0(%1)" : "=r"(value) : "r"(p) : "memory");
  if (value != expected_bytes(at, 2)) return 4;
  __asm__ volatile("lh %0, 0(%1)" : "=r"(signed_value) : "r"(p) : "memory");
  if (signed_value != (int16_t)expected_bytes(at, 2)) return 5;

  double fp;
  __asm__ volatile("fld %0, 0(%2)\n\tfmv.x.d %1, %0" : "=f"(fp), "=r"(value) : "r"(p) : "memory");
  if (value != expected_bytes(at, 8)) return 6;
  return 0;
}

/* a store writes exactly its bytes */
static int check_store(int at, int size) {
  int first = at - 8;
  reset_area(first);
  uint64_t value = 0xf0e1d2c3b4a59687ull;
  uint8_t *p = area + at;
  switch (size) {
    case 2: __asm__ volatile("sh %0, 0(%1)" : : "r"(value), "r"(p) : "memory"); break;
    case 4: __asm__ volatile("sw %0, 0(%1)" : : "r"(value), "r"(p) : "memory"); break;
    case 8: __asm__ volatile("sd %0, 0(%1)" : : "r"(value), "r"(p) : "memory"); break;
    default: __asm__ volatile("fsd %0, 0(%1)" : : "f"(0.1), "r"(p) : "memory");
      value = 0x3fb999999999999aull;
      size = 8;
      break;
  }
  for (int i = 0; i < 24; i++) {
    int index = first + i;
    uint8_t expected = (index >= at && index < at + size) ? (uint8_t)(value >> (8 * (index - at)))
                                                          : pattern(index);
    if (area[index] != expected) return 1;
  }
  return 0;
}

int main(void) {
  for (unsigned s = 0; s < sizeof(starts) / sizeof(starts[0]); s++) {
    int at = starts[s];
    reset_area(at);
    int result = check_loads(at);
    if (result) return 10 * (int)(s + 1) + result;
  }
  for (unsigned s = 0; s < sizeof(starts) / sizeof(starts[0]); s++) {
    int at = starts[s] + 8;
    for (int size = 2; size <= 16; size *= 2)
      if (check_store(at, size)) return 200 + 4 * (int)s + size / 4;
  }

  /* store then load back across the page boundary, forwarded or not */
  uint8_t *p = area + 4092;
  uint64_t value;
  __asm__ volatile("sd %1, 0(%2)\n\tld %0, 0(%2)"
                   : "=&r"(value)
                   : "r"(0x0807060504030201ull), "r"(p)
                   : "memory");
  if (value != 0x0807060504030201ull) return 300;
  __asm__ volatile("sw %1, 2(%2)\n\tld %0, 0(%2)"
                   : "=&r"(value)
                   : "r"(0xaabbccdd), "r"(p)
                   : "memory");
  if (value != 0x0807aabbccdd0201ull) return 301;
  return 0;
}
