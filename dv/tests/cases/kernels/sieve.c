#include "dgf_test.h"

#define LIMIT 4096

static uint8_t composite[LIMIT];

__attribute__((noinline)) static int sieve(void) {
  for (int i = 0; i < LIMIT; i++) composite[i] = 0;
  composite[0] = 1;
  composite[1] = 1;
  for (int i = 2; i * i < LIMIT; i++)
    if (!composite[i])
      for (int j = i * i; j < LIMIT; j += i) composite[j] = 1;
  int primes = 0;
  for (int i = 0; i < LIMIT; i++) primes += !composite[i];
  return primes;
}

/* reference: trial division by 2, 3 and every 6k - 1 and 6k + 1 */
static int is_prime(uint32_t n) {
  if (n < 4) return n >= 2;
  if (n % 2 == 0 || n % 3 == 0) return 0;
  for (uint32_t d = 5; d * d <= n; d += 6)
    if (n % d == 0 || n % (d + 2) == 0) return 0;
  return 1;
}

int main(void) {
  int cold = sieve();
  for (uint32_t n = 0; n < LIMIT; n++)
    if (is_prime(n) != !composite[n]) return 1;

  dgf_mark_t start = dgf_mark();
  int warm = sieve();
  dgf_perf_since(start);

  if (warm != cold) return 2;
  return 0;
}
