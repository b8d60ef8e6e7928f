#include "dgf_test.h"

#define SIZE 20

static int32_t a[SIZE][SIZE];
static int32_t b[SIZE][SIZE];
static int64_t c[SIZE][SIZE];

static void fill(uint32_t seed) {
  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j++) {
      seed = seed * 1664525u + 1013904223u;
      a[i][j] = (int32_t)(seed >> 8) - (1 << 23);
      seed = seed * 1664525u + 1013904223u;
      b[i][j] = (int32_t)(seed >> 12) - (1 << 19);
    }
}

__attribute__((noinline)) static void multiply(void) {
  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j++) {
      int64_t sum = 0;
      for (int k = 0; k < SIZE; k++) sum += (int64_t)a[i][k] * b[k][j];
      c[i][j] = sum;
    }
}

/*
 * Every row sum of C must equal the row of A times the row sums of B, and
 * every column sum the column sums of A times the column of B, so any single
 * wrong element is caught without a second full product.
 */
static int check(void) {
  int64_t b_row_sum[SIZE];
  int64_t a_column_sum[SIZE];
  for (int k = 0; k < SIZE; k++) {
    b_row_sum[k] = 0;
    a_column_sum[k] = 0;
    for (int j = 0; j < SIZE; j++) {
      b_row_sum[k] += b[k][j];
      a_column_sum[k] += a[j][k];
    }
  }
  for (int i = 0; i < SIZE; i++) {
    int64_t expected = 0;
    int64_t seen = 0;
    for (int k = 0; k < SIZE; k++) expected += (int64_t)a[i][k] * b_row_sum[k];
    for (int j = 0; j < SIZE; j++) seen += c[i][j];
    if (seen != expected) return 1;
  }
  for (int j = 0; j < SIZE; j++) {
    int64_t expected = 0;
    int64_t seen = 0;
    for (int k = 0; k < SIZE; k++) expected += a_column_sum[k] * b[k][j];
    for (int i = 0; i < SIZE; i++) seen += c[i][j];
    if (seen != expected) return 2;
  }
  return 0;
}

int main(void) {
  fill(3);
  multiply();
  int result = check();
  if (result) return result;

  fill(4);
  dgf_mark_t start = dgf_mark();
  multiply();
  dgf_perf_since(start);
  result = check();
  if (result) return 2 + result;
  return 0;
}
