/* the programmable counters count their events, and a simple loop is predicted */
#include "dgf_test.h"

#define CSR_WRITE(csr, value) __asm__ volatile("csrw " #csr ", %0" : : "r"(value))
#define CSR_READ(csr)                                  \
  ({                                                   \
    uint64_t value_;                                   \
    __asm__ volatile("csrr %0, " #csr : "=r"(value_)); \
    value_;                                            \
  })

/* event numbers of mhpmevent */
#define EVENT_MISPREDICT 1
#define EVENT_ITLB_MISS 3
#define EVENT_DCACHE_MISS 4
#define EVENT_DTLB_MISS 5
#define EVENT_L2_MISS 6
#define EVENT_LOAD_REPLAY 7
#define EVENT_SLOT_FILLED 30
#define EVENT_SLOT_EMPTY_REDIRECT 31
#define EVENT_SLOT_EMPTY 32
#define EVENT_COMMITTED 47

#define WORDS 8192
#define REGIONS 40
#define FAR_BASE 0x88000000ull
#define FAR_STRIDE 0x200000ull
#define LOOP_TRIPS 2000
#define MISPREDICT_LIMIT 100

static volatile uint64_t data[WORDS] __attribute__((aligned(4096)));

int main(void) {
  CSR_WRITE(mhpmevent3, EVENT_MISPREDICT);
  CSR_WRITE(mhpmevent4, EVENT_ITLB_MISS);
  CSR_WRITE(mhpmevent5, EVENT_DCACHE_MISS);
  CSR_WRITE(mhpmevent6, EVENT_DTLB_MISS);
  CSR_WRITE(mhpmevent7, EVENT_LOAD_REPLAY);
  CSR_WRITE(mhpmevent8, EVENT_L2_MISS);
  CSR_WRITE(mhpmcounter3, 0);
  CSR_WRITE(mhpmcounter4, 0);
  CSR_WRITE(mhpmcounter5, 0);
  CSR_WRITE(mhpmcounter6, 0);
  CSR_WRITE(mhpmcounter7, 0);
  CSR_WRITE(mhpmcounter8, 0);
  CSR_WRITE(mcountinhibit, 0);

  /* one load a line over 64 KiB and sixteen pages: misses, replays and tlb fills */
  uint64_t sum = 0;
  for (int i = 0; i < WORDS; i += 8) sum += data[i];
  DGF_KEEP(sum);
  if (sum != 0) return 1;

  /* forty 2 MiB regions, more than the data tlb holds */
  for (uint64_t region = 0; region < REGIONS; region++) {
    volatile uint64_t *slot = (volatile uint64_t *)(FAR_BASE + region * FAR_STRIDE);
    *slot = region + 1;
  }
  for (uint64_t region = 0; region < REGIONS; region++) {
    volatile uint64_t *slot = (volatile uint64_t *)(FAR_BASE + region * FAR_STRIDE);
    if (*slot != region + 1) return 9;
  }

  if (CSR_READ(mhpmcounter5) == 0) return 3;
  if (CSR_READ(mhpmcounter6) == 0) return 4;
  if (CSR_READ(mhpmcounter7) == 0) return 5;
  if (CSR_READ(mhpmcounter8) == 0) return 6;

  /* a counted loop of one backward branch mispredicts a few times, not every trip */
  uint64_t before = CSR_READ(mhpmcounter3);
  uint64_t trips = LOOP_TRIPS;
  __asm__ volatile("1: addi %0, %0, -1\n\tbnez %0, 1b" : "+r"(trips));
  uint64_t mispredicts = CSR_READ(mhpmcounter3) - before;
  if (mispredicts == 0) return 7;
  if (mispredicts > MISPREDICT_LIMIT) return 8;

  /* the same with the branch at the start of the block after the loop head's block,
     which fetch reaches sequentially */
  before = CSR_READ(mhpmcounter3);
  trips = LOOP_TRIPS;
  __asm__ volatile(
      ".option push\n\t.option norvc\n\t.balign 32\n"
      "2:\tnop\n\tnop\n\tnop\n\tnop\n\tnop\n\tnop\n\tnop\n\t"
      "addi %0, %0, -1\n\tbnez %0, 2b\n\t.option pop"
      : "+r"(trips));
  mispredicts = CSR_READ(mhpmcounter3) - before;
  if (mispredicts > MISPREDICT_LIMIT) return 10;

  /* slot events add up to four a cycle: filled slots cover the committed macro-ops, and the
     loop's exit leaves slots empty behind its redirect */
  CSR_WRITE(mhpmevent4, EVENT_SLOT_FILLED);
  CSR_WRITE(mhpmevent5, EVENT_COMMITTED);
  CSR_WRITE(mhpmevent6, EVENT_SLOT_EMPTY_REDIRECT);
  CSR_WRITE(mhpmevent7, EVENT_SLOT_EMPTY);
  uint64_t cycles = CSR_READ(mcycle);
  uint64_t instructions = CSR_READ(minstret);
  uint64_t filled = CSR_READ(mhpmcounter4);
  uint64_t committed = CSR_READ(mhpmcounter5);
  uint64_t redirect = CSR_READ(mhpmcounter6);
  uint64_t empty = CSR_READ(mhpmcounter7);
  trips = LOOP_TRIPS;
  __asm__ volatile("3: addi %0, %0, -1\n\tbnez %0, 3b" : "+r"(trips));
  empty = CSR_READ(mhpmcounter7) - empty;
  redirect = CSR_READ(mhpmcounter6) - redirect;
  committed = CSR_READ(mhpmcounter5) - committed;
  filled = CSR_READ(mhpmcounter4) - filled;
  instructions = CSR_READ(minstret) - instructions;
  cycles = CSR_READ(mcycle) - cycles;
  if (committed < LOOP_TRIPS || committed > instructions) return 11;
  if (filled < committed) return 12;
  if (filled + redirect + empty > 4 * cycles) return 13;
  if (redirect == 0) return 14;
  return 0;
}
