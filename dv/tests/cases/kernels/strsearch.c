#include "dgf_test.h"

#define LENGTH 2048
#define PATTERNS 3

static char text[LENGTH];

static const char *const patterns[PATTERNS] = {"abca", "dacab", "cadbadc"};

/* Horspool search, the kernel */
__attribute__((noinline)) static int count_horspool(const char *haystack, int length,
                                                    const char *needle) {
  int needle_length = 0;
  while (needle[needle_length]) needle_length++;

  int shift[256];
  for (int i = 0; i < 256; i++) shift[i] = needle_length;
  for (int i = 0; i < needle_length - 1; i++) shift[(uint8_t)needle[i]] = needle_length - 1 - i;

  int found = 0;
  int position = 0;
  while (position + needle_length <= length) {
    int i = needle_length - 1;
    while (i >= 0 && haystack[position + i] == needle[i]) i--;
    if (i < 0) found++;
    position += shift[(uint8_t)haystack[position + needle_length - 1]];
  }
  return found;
}

/* reference: compare at every position */
__attribute__((noinline)) static int count_naive(const char *haystack, int length,
                                                 const char *needle) {
  int found = 0;
  for (int position = 0; position < length; position++) {
    int i = 0;
    while (needle[i] && position + i < length && haystack[position + i] == needle[i]) i++;
    if (!needle[i]) found++;
  }
  return found;
}

static int search_all(int *counts) {
  int total = 0;
  for (int p = 0; p < PATTERNS; p++) {
    counts[p] = count_horspool(text, LENGTH, patterns[p]);
    total += counts[p];
  }
  return total;
}

int main(void) {
  uint32_t state = 11;
  for (int i = 0; i < LENGTH; i++) {
    state = state * 1664525u + 1013904223u;
    text[i] = (char)('a' + (state >> 30));
  }

  int cold[PATTERNS];
  int warm[PATTERNS];
  int total = search_all(cold);
  dgf_mark_t start = dgf_mark();
  search_all(warm);
  dgf_perf_since(start);

  /* a search that finds nothing would prove little */
  if (total == 0) return 1;
  for (int p = 0; p < PATTERNS; p++) {
    if (cold[p] != warm[p]) return 2;
    if (warm[p] != count_naive(text, LENGTH, patterns[p])) return 3 + p;
  }
  return 0;
}
