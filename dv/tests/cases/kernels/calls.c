#include "dgf_test.h"

#define CSR_WRITE(csr, value) __asm__ volatile("csrw " #csr ", %0" : : "r"(value))
#define CSR_READ(csr)                                  \
  ({                                                   \
    uint64_t value_;                                   \
    __asm__ volatile("csrr %0, " #csr : "=r"(value_)); \
    value_;                                            \
  })

#define EVENT_RETURN_HIT 12
#define EVENT_RETURN 13

#define NODES 255
#define FIB_N 14
#define ROUNDS 4

/* a complete binary tree in an array: the children of node i are 2i+1 and 2i+2 */
static uint32_t value[NODES];

__attribute__((noinline)) static uint64_t tree_sum(int node) {
  if (node >= NODES) return 0;
  uint64_t left = tree_sum(2 * node + 1);
  uint64_t right = tree_sum(2 * node + 2);
  return value[node] + 3 * left + (right ^ 1);
}

__attribute__((noinline)) static uint64_t fib(int n) {
  if (n < 2) return (uint64_t)n;
  return fib(n - 1) + fib(n - 2);
}

/* the same sums without calls, from the leaves up */
static uint64_t tree_sum_direct(void) {
  static uint64_t sum[NODES];
  for (int node = NODES - 1; node >= 0; node--) {
    uint64_t left = (2 * node + 1 < NODES) ? sum[2 * node + 1] : 0;
    uint64_t right = (2 * node + 2 < NODES) ? sum[2 * node + 2] : 0;
    sum[node] = value[node] + 3 * left + (right ^ 1);
  }
  return sum[0];
}

static uint64_t fib_direct(int n) {
  uint64_t a = 0;
  uint64_t b = 1;
  for (int i = 0; i < n; i++) {
    uint64_t next = a + b;
    a = b;
    b = next;
  }
  return a;
}

static uint64_t pass(void) {
  uint64_t total = 0;
  for (int r = 0; r < ROUNDS; r++) total += tree_sum(0) + fib(FIB_N);
  return total;
}

int main(void) {
  uint32_t state = 11;
  for (int i = 0; i < NODES; i++) {
    state = state * 1664525u + 1013904223u;
    value[i] = state >> 20;
  }

  uint64_t cold = pass();

  CSR_WRITE(mhpmevent3, EVENT_RETURN_HIT);
  CSR_WRITE(mhpmevent4, EVENT_RETURN);
  CSR_WRITE(mhpmcounter3, 0);
  CSR_WRITE(mhpmcounter4, 0);
  CSR_WRITE(mcountinhibit, 0);
  dgf_mark_t start = dgf_mark();
  uint64_t warm = pass();
  dgf_perf_since(start);
  uint64_t hits = CSR_READ(mhpmcounter3);
  uint64_t returns = CSR_READ(mhpmcounter4);
  DGF_REG64(DGF_PERF) = hits;
  DGF_REG64(DGF_PERF) = returns;

  uint64_t expected = ROUNDS * (tree_sum_direct() + fib_direct(FIB_N));
  if (cold != expected) return 1;
  if (warm != expected) return 2;
  if (returns == 0 || hits > returns) return 3;
  return 0;
}
