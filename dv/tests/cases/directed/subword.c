#include "dgf_test.h"

#define WORDS 4
#define ROUNDS 150

static volatile uint8_t target[WORDS * 8] __attribute__((aligned(64)));

/* the expected contents live in registers only */
static uint64_t shadow[WORDS];

static void store(int size, int offset, uint64_t value) {
  volatile uint8_t *address = target + offset;
  switch (size) {
    case 1: *address = (uint8_t)value; break;
    case 2: *(volatile uint16_t *)address = (uint16_t)value; break;
    case 4: *(volatile uint32_t *)address = (uint32_t)value; break;
    default: *(volatile uint64_t *)address = value; break;
  }
  uint64_t mask = (size == 8) ? ~0ull : ((1ull << (8 * size)) - 1);
  int shift = 8 * (offset & 7);
  uint64_t *word = &shadow[offset >> 3];
  *word = (*word & ~(mask << shift)) | ((value & mask) << shift);
}

/* every load size at every aligned offset */
static int check_all(void) {
  for (int word = 0; word < WORDS; word++) {
    uint64_t expected = shadow[word];
    volatile uint8_t *base = target + 8 * word;
    if (*(volatile uint64_t *)base != expected) return 1;
    for (int i = 0; i < 2; i++) {
      int32_t half = (int32_t)(expected >> (32 * i));
      if (*(volatile int32_t *)(base + 4 * i) != half) return 2;
      if (*(volatile uint32_t *)(base + 4 * i) != (uint32_t)half) return 3;
    }
    for (int i = 0; i < 4; i++)
      if (*(volatile int16_t *)(base + 2 * i) != (int16_t)(expected >> (16 * i))) return 4;
    for (int i = 0; i < 8; i++)
      if (*(volatile uint8_t *)(base + i) != (uint8_t)(expected >> (8 * i))) return 5;
  }
  return 0;
}

/* fixed sequences of back-to-back stores to one word */
static int fixed(void) {
  uint64_t *word = (uint64_t *)target;
  int result;

  __asm__ volatile(
      "sw %1, 0(%0)\n\t"
      "sw %2, 4(%0)\n\t"
      :
      : "r"(word), "r"(0x11223344), "r"(0x55667788)
      : "memory");
  if (*(volatile uint64_t *)word != 0x5566778811223344ull) return 10;

  __asm__ volatile(
      "sb %1, 0(%0)\n\t"
      "sb %1, 2(%0)\n\t"
      "sb %2, 1(%0)\n\t"
      "sb %2, 3(%0)\n\t"
      "sb %1, 4(%0)\n\t"
      "sb %2, 5(%0)\n\t"
      "sb %1, 6(%0)\n\t"
      "sb %2, 7(%0)\n\t"
      :
      : "r"(word), "r"(0xa1), "r"(0xb2)
      : "memory");
  if (*(volatile uint64_t *)word != 0xb2a1b2a1b2a1b2a1ull) return 11;

  __asm__ volatile(
      "sd %1, 0(%0)\n\t"
      "sh %2, 6(%0)\n\t"
      "sb %3, 3(%0)\n\t"
      "sh %3, 0(%0)\n\t"
      "sb %2, 1(%0)\n\t"
      :
      : "r"(word), "r"(0x0102030405060708ull), "r"(0xcafe), "r"(0x77)
      : "memory");
  if (*(volatile uint64_t *)word != 0xcafe03047706fe77ull) return 12;

  /* a load between the stores reads a merge of both */
  uint64_t middle;
  __asm__ volatile(
      "sd zero, 0(%1)\n\t"
      "sw %2, 4(%1)\n\t"
      "sh %3, 2(%1)\n\t"
      "ld %0, 0(%1)\n\t"
      "sb %3, 7(%1)\n\t"
      : "=&r"(middle)
      : "r"(word), "r"(0x89abcdef), "r"(0x4242)
      : "memory");
  if (middle != 0x89abcdef42420000ull) return 13;
  if (*(volatile uint64_t *)word != 0x42abcdef42420000ull) return 14;

  for (int i = 0; i < WORDS; i++) shadow[i] = 0;
  for (int i = 0; i < WORDS; i++) store(8, 8 * i, 0);
  result = check_all();
  return result ? 20 + result : 0;
}

int main(void) {
  int result = fixed();
  if (result) return result;

  uint32_t state = 23;
  for (int round = 0; round < ROUNDS; round++) {
    for (int i = 0; i < 4; i++) {
      state = state * 1664525u + 1013904223u;
      int size = 1 << ((state >> 28) & 3);
      int offset = (int)((state >> 20) & (WORDS * 8 - 1)) & ~(size - 1);
      if ((state >> 16) & 1) offset &= 7;
      store(size, offset, ((uint64_t)state << 32) | (state * 2654435761u));
    }
    result = check_all();
    if (result) return 30 + result;
    if ((round & 15) == 0) __asm__ volatile("fence" ::: "memory");
  }
  return 0;
}
