#include "dgf_test.h"

#define LENGTH 2048
#define POLYNOMIAL 0xedb88320u

static uint8_t buffer[LENGTH];
static uint32_t table[256];

static void make_table(void) {
  for (uint32_t i = 0; i < 256; i++) {
    uint32_t crc = i;
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (POLYNOMIAL & -(crc & 1));
    table[i] = crc;
  }
}

__attribute__((noinline)) static uint32_t crc_table(const uint8_t *bytes, int length) {
  uint32_t crc = 0xffffffffu;
  for (int i = 0; i < length; i++) crc = table[(crc ^ bytes[i]) & 0xff] ^ (crc >> 8);
  return ~crc;
}

/* reference: one bit at a time, no table */
__attribute__((noinline)) static uint32_t crc_bitwise(const uint8_t *bytes, int length) {
  uint32_t crc = 0xffffffffu;
  for (int i = 0; i < length; i++) {
    crc ^= bytes[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (POLYNOMIAL & -(crc & 1));
  }
  return ~crc;
}

int main(void) {
  static const uint8_t check_string[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};

  make_table();

  /* the standard check value of CRC-32 */
  if (crc_table(check_string, 9) != 0xcbf43926u) return 1;
  if (crc_bitwise(check_string, 9) != 0xcbf43926u) return 2;

  uint32_t state = 7;
  for (int i = 0; i < LENGTH; i++) {
    state = state * 1103515245u + 12345u;
    buffer[i] = (uint8_t)(state >> 16);
  }

  uint32_t cold = crc_table(buffer, LENGTH);
  dgf_mark_t start = dgf_mark();
  uint32_t warm = crc_table(buffer, LENGTH);
  DGF_KEEP(warm);
  dgf_perf_since(start);

  if (cold != warm) return 3;
  if (warm != crc_bitwise(buffer, LENGTH)) return 4;
  return 0;
}
