#include "dgf_test.h"

#define COUNT 512
#define SMALL 12

static uint32_t data[COUNT];

static uint32_t next_random(uint32_t *state) {
  *state = *state * 1664525u + 1013904223u;
  return *state ^ (*state >> 13);
}

typedef struct {
  uint64_t sum;
  uint64_t squares;
  uint32_t xor_all;
} multiset_t;

static multiset_t fill(uint32_t seed) {
  multiset_t set = {0, 0, 0};
  for (int i = 0; i < COUNT; i++) {
    uint32_t value = next_random(&seed);
    if ((i & 7) == 3) value &= 0xff;
    data[i] = value;
    set.sum += value;
    set.squares += (uint64_t)value * value;
    set.xor_all ^= value;
  }
  return set;
}

static void insertion_sort(uint32_t *first, int count) {
  for (int i = 1; i < count; i++) {
    uint32_t value = first[i];
    int j = i - 1;
    while (j >= 0 && first[j] > value) {
      first[j + 1] = first[j];
      j--;
    }
    first[j + 1] = value;
  }
}

__attribute__((noinline)) static void quick_sort(uint32_t *first, int count) {
  while (count > SMALL) {
    uint32_t a = first[0];
    uint32_t b = first[count / 2];
    uint32_t c = first[count - 1];
    uint32_t pivot = (a < b) ? ((b < c) ? b : ((a < c) ? c : a))
                             : ((a < c) ? a : ((b < c) ? c : b));
    int low = 0;
    int high = count - 1;
    while (low <= high) {
      while (first[low] < pivot) low++;
      while (first[high] > pivot) high--;
      if (low <= high) {
        uint32_t swap = first[low];
        first[low] = first[high];
        first[high] = swap;
        low++;
        high--;
      }
    }

    /* recurse into the smaller side to bound the stack */
    if (high + 1 < count - low) {
      quick_sort(first, high + 1);
      first += low;
      count -= low;
    } else {
      quick_sort(first + low, count - low);
      count = high + 1;
    }
  }
  insertion_sort(first, count);
}

static int check(multiset_t expected) {
  multiset_t seen = {0, 0, 0};
  for (int i = 0; i < COUNT; i++) {
    if (i > 0 && data[i - 1] > data[i]) return 1;
    seen.sum += data[i];
    seen.squares += (uint64_t)data[i] * data[i];
    seen.xor_all ^= data[i];
  }
  if (seen.sum != expected.sum || seen.squares != expected.squares ||
      seen.xor_all != expected.xor_all)
    return 2;
  return 0;
}

int main(void) {
  multiset_t expected = fill(1);
  quick_sort(data, COUNT);
  int result = check(expected);
  if (result) return result;

  expected = fill(2);
  dgf_mark_t start = dgf_mark();
  quick_sort(data, COUNT);
  dgf_perf_since(start);
  result = check(expected);
  if (result) return 2 + result;
  return 0;
}
