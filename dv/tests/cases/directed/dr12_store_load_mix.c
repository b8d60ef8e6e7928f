#include "dgf_test.h"

#define TARGET_BYTES 512
#define OTHER_WORDS  512
#define ROUNDS       80
#define STREAM       384

static volatile uint8_t target[TARGET_BYTES] __attribute__((aligned(64)));
static volatile uint64_t other[OTHER_WORDS] __attribute__((aligned(64)));

/* expected bytes, written and read one byte at a time */
static uint8_t shadow[TARGET_BYTES];

static uint32_t state = 0x2545f491u;

static uint32_t next_random(void) {
  state ^= state << 13;
  state ^= state >> 17;
  state ^= state << 5;
  return state;
}

static void store(int size, int offset, uint64_t value) {
  volatile uint8_t *address = target + offset;
  switch (size) {
    case 1: *address = (uint8_t)value; break;
    case 2: *(volatile uint16_t *)address = (uint16_t)value; break;
    case 4: *(volatile uint32_t *)address = (uint32_t)value; break;
    default: *(volatile uint64_t *)address = value; break;
  }
  for (int i = 0; i < size; i++) shadow[offset + i] = (uint8_t)(value >> (8 * i));
}

static uint64_t expected(int size, int offset) {
  uint64_t value = 0;
  for (int i = size - 1; i >= 0; i--) value = (value << 8) | shadow[offset + i];
  return value;
}

static uint64_t load(int size, int offset) {
  volatile uint8_t *address = target + offset;
  switch (size) {
    case 1: return *address;
    case 2: return *(volatile uint16_t *)address;
    case 4: return *(volatile uint32_t *)address;
    default: return *(volatile uint64_t *)address;
  }
}

/* sign-extending loads of the same bytes */
static int64_t load_signed(int size, int offset) {
  volatile uint8_t *address = target + offset;
  switch (size) {
    case 1: return *(volatile int8_t *)address;
    case 2: return *(volatile int16_t *)address;
    case 4: return *(volatile int32_t *)address;
    default: return *(volatile int64_t *)address;
  }
}

static int64_t sign_extend(uint64_t value, int size) {
  int shift = 64 - 8 * size;
  return (int64_t)(value << shift) >> shift;
}

/* fixed back-to-back sequences on the first line */
static int fixed(void) {
  volatile uint64_t *word = (volatile uint64_t *)target;
  uint64_t first;
  uint64_t second;
  uint64_t third;

  /* sb, sh and sw into one doubleword, then ld */
  __asm__ volatile(
      "sd zero, 0(%3)\n\t"
      "sb %4, 1(%3)\n\t"
      "sh %5, 2(%3)\n\t"
      "sw %6, 4(%3)\n\t"
      "ld %0, 0(%3)\n\t"
      "sb %5, 7(%3)\n\t"
      "lw %1, 4(%3)\n\t"
      "lhu %2, 0(%3)\n\t"
      : "=&r"(first), "=&r"(second), "=&r"(third)
      : "r"(word), "r"(0x5a), "r"(0xbeef), "r"(0x01234567)
      : "memory");
  if (first != 0x01234567beef5a00ull) return 1;
  if (second != 0xffffffffef234567ull) return 2;
  if (third != 0x5a00) return 3;

  /* ld of bytes from two stores, each covering half */
  __asm__ volatile(
      "sw %3, 8(%2)\n\t"
      "sw %4, 12(%2)\n\t"
      "ld %0, 8(%2)\n\t"
      "sh %4, 10(%2)\n\t"
      "lwu %1, 8(%2)\n\t"
      : "=&r"(first), "=&r"(second)
      : "r"(word), "r"(0x89abcdef), "r"(0x76543210)
      : "memory");
  if (first != 0x7654321089abcdefull) return 4;
  if (second != 0x3210cdefull) return 5;

  /* an older wide store under a younger narrow one, then a load across both */
  __asm__ volatile(
      "sd %3, 16(%2)\n\t"
      "sb %4, 19(%2)\n\t"
      "lw %0, 16(%2)\n\t"
      "sh %4, 22(%2)\n\t"
      "ld %1, 16(%2)\n\t"
      : "=&r"(first), "=&r"(second)
      : "r"(word), "r"(0x1122334455667788ull), "r"(0xa5c3)
      : "memory");
  if (first != 0xffffffffc3667788ull) return 6;
  if (second != 0xa5c33344c3667788ull) return 7;

  /* store then load of the same word, with loads to another line between */
  __asm__ volatile(
      "sd %3, 24(%2)\n\t"
      "ld %1, 64(%2)\n\t"
      "ld %0, 24(%2)\n\t"
      "sd %0, 72(%2)\n\t"
      "ld %1, 72(%2)\n\t"
      : "=&r"(first), "=&r"(second)
      : "r"(word), "r"(0x0f1e2d3c4b5a6978ull)
      : "memory");
  if (first != 0x0f1e2d3c4b5a6978ull) return 8;
  if (second != 0x0f1e2d3c4b5a6978ull) return 9;

  /* bring the shadow back in step */
  for (int i = 0; i < 80; i += 8) store(8, i, 0);
  return 0;
}

/* random bursts of stores with loads of the same, overlapping and other lines */
static int bursts(void) {
  int last = 0;
  for (int round = 0; round < ROUNDS; round++) {
    int count = 1 + (int)(next_random() & 7);
    for (int i = 0; i < count; i++) {
      uint32_t bits = next_random();
      int size = 1 << (bits & 3);
      int offset;
      if ((bits >> 2) & 1)
        offset = (last & ~7) | (int)((bits >> 4) & 7);
      else
        offset = (int)((bits >> 8) & (TARGET_BYTES - 1));
      offset &= ~(size - 1);
      uint64_t value = ((uint64_t)next_random() << 32) | next_random();
      store(size, offset, value);
      last = offset;

      switch ((bits >> 20) & 3) {
        case 0: {
          int word = offset & ~7;
          if (load(8, word) != expected(8, word)) return 10;
          break;
        }
        case 1: {
          int width = 1 << ((bits >> 22) & 3);
          int at = (offset & ~7) + (int)((bits >> 24) & 7);
          at &= ~(width - 1);
          if (load_signed(width, at) != sign_extend(expected(width, at), width)) return 11;
          break;
        }
        case 2: {
          int index = (int)((bits >> 12) & (OTHER_WORDS - 1));
          if (other[index] != (uint64_t)index * 0x9e3779b97f4a7c15ull) return 12;
          break;
        }
        default:
          break;
      }
    }
    int at = (int)(next_random() & (TARGET_BYTES - 8)) & ~7;
    if (load(8, at) != expected(8, at)) return 13;
  }
  return 0;
}

/*
 * A store every iteration beside two loads of other lines, so stores must
 * drain while loads keep the tags busy.
 */
static int stream(void) {
  uint64_t sum = 0;
  for (int i = 0; i < STREAM; i++) {
    int index = (i * 7) & (OTHER_WORDS - 1);
    uint64_t a = other[index];
    uint64_t b = other[(index + 64) & (OTHER_WORDS - 1)];
    sum += a ^ b;
    int size = 1 << (i & 3);
    int offset = (i * 12) & (TARGET_BYTES - 1) & ~(size - 1);
    store(size, offset, a + b + (uint64_t)i);
  }

  uint64_t check = 0;
  for (int i = 0; i < STREAM; i++) {
    int index = (i * 7) & (OTHER_WORDS - 1);
    uint64_t a = (uint64_t)index * 0x9e3779b97f4a7c15ull;
    uint64_t b = (uint64_t)((index + 64) & (OTHER_WORDS - 1)) * 0x9e3779b97f4a7c15ull;
    check += a ^ b;
  }
  if (sum != check) return 20;
  return 0;
}

/* the target against the shadow, by doublewords and at the end by bytes */
static int compare_all(int bytes) {
  if (bytes)
    for (int i = 0; i < TARGET_BYTES; i++)
      if (target[i] != shadow[i]) return 30;
  for (int i = 0; i < TARGET_BYTES; i += 8)
    if (load(8, i) != expected(8, i)) return 31;
  return 0;
}

int main(void) {
  for (int i = 0; i < OTHER_WORDS; i++) other[i] = (uint64_t)i * 0x9e3779b97f4a7c15ull;
  for (int i = 0; i < TARGET_BYTES; i++) store(1, i, (uint64_t)(i * 29 + 3));

  int result = compare_all(0);
  if (result) return result;
  result = fixed();
  if (result) return result;
  result = compare_all(0);
  if (result) return result + 10;
  result = bursts();
  if (result) return result;
  result = compare_all(0);
  if (result) return result + 20;
  result = stream();
  if (result) return result;
  return compare_all(1);
}
