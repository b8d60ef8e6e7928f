/*
 * Loads from 768 pages of 4 KiB, more than the DTLB holds and fewer than the
 * L2 TLB, in four passes, with LOADS_PER_PAGE loads from one line of each
 * page in a visit. M-mode builds Sv39 tables for a window of those
 * pages and runs the passes with MPRV set, so its loads are translated as
 * S-mode loads. The report gives cycles, instructions, ITLB and DTLB misses,
 * L2 TLB misses, walks and walks started from the page-walk cache.
 */
#include "dgf_test.h"

#ifndef LOADS_PER_PAGE
#define LOADS_PER_PAGE 4
#endif
#define PAGES 768
#define PASSES 4
#define WINDOW 0x40000000ull
#define WORDS_PER_PAGE 512
#define LEAF (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

#define EVENT_ITLB_MISS 3
#define EVENT_DTLB_MISS 5
#define EVENT_L2TLB_MISS 18
#define EVENT_WALK 19
#define EVENT_WALK_CACHE_HIT 20

#define CSR_WRITE(csr, value) __asm__ volatile("csrw " #csr ", %0" : : "r"(value) : "memory")
#define CSR_READ(csr)                                  \
  ({                                                   \
    uint64_t value_;                                   \
    __asm__ volatile("csrr %0, " #csr : "=r"(value_)); \
    value_;                                            \
  })

static uint64_t root_table[512] __attribute__((aligned(4096)));
static uint64_t level1_table[512] __attribute__((aligned(4096)));
static uint64_t level0_tables[2][512] __attribute__((aligned(4096)));
static uint64_t frames[PAGES][WORDS_PER_PAGE] __attribute__((aligned(4096), section(".noinit")));

static uint64_t pointer(const void *table) { return (((uint64_t)(uintptr_t)table >> 12) << 10) | PTE_V; }

/* the first words of one line of each page a pass, another line each pass */
__attribute__((noinline)) static uint64_t sweep(volatile uint64_t *window) {
  uint64_t sum = 0;
  for (int pass = 0; pass < PASSES; pass++) {
    int line = pass * 8 + 8;
    for (int page = 0; page < PAGES; page++) {
      for (int word = 0; word < LOADS_PER_PAGE; word++) {
        sum += window[page * WORDS_PER_PAGE + line + word];
      }
    }
  }
  return sum;
}

int main(void) {
  uint64_t expected = 0;

  for (int page = 0; page < PAGES; page++) {
    for (int pass = 0; pass < PASSES; pass++) {
      for (int word = 0; word < LOADS_PER_PAGE; word++) {
        uint64_t value = (uint64_t)page * 5 + (uint64_t)pass * 3 + (uint64_t)word + 1;
        frames[page][pass * 8 + 8 + word] = value;
        expected += value;
      }
    }
  }

  /* main memory as a gigapage, the window through two level-0 tables */
  root_table[2] = GIGA_MAIN;
  root_table[WINDOW >> 30] = pointer(level1_table);
  level1_table[0] = pointer(level0_tables[0]);
  level1_table[1] = pointer(level0_tables[1]);
  for (int page = 0; page < PAGES; page++) {
    level0_tables[page / 512][page % 512] = (((uint64_t)(uintptr_t)frames[page] >> 12) << 10) | LEAF;
  }
  CSR_WRITE(satp, (8ull << 60) | ((uint64_t)(uintptr_t)root_table >> 12));
  __asm__ volatile("sfence.vma" : : : "memory");

  CSR_WRITE(mhpmevent3, EVENT_ITLB_MISS);
  CSR_WRITE(mhpmevent4, EVENT_DTLB_MISS);
  CSR_WRITE(mhpmevent5, EVENT_L2TLB_MISS);
  CSR_WRITE(mhpmevent6, EVENT_WALK);
  CSR_WRITE(mhpmevent7, EVENT_WALK_CACHE_HIT);
  CSR_WRITE(mhpmcounter3, 0);
  CSR_WRITE(mhpmcounter4, 0);
  CSR_WRITE(mhpmcounter5, 0);
  CSR_WRITE(mhpmcounter6, 0);
  CSR_WRITE(mhpmcounter7, 0);
  CSR_WRITE(mcountinhibit, 0);

  /* loads and stores as S-mode with Sv39 */
  CSR_WRITE(mstatus, (CSR_READ(mstatus) & ~(uint64_t)MSTATUS_MPP) | ((uint64_t)PRV_S << 11));

  /* dgf_mark loads fromhost, which these tables leave unmapped, so MPRV is
     set inside the marks only */
  dgf_mark_t start = dgf_mark();
  CSR_WRITE(mstatus, CSR_READ(mstatus) | MSTATUS_MPRV);
  uint64_t sum = sweep((volatile uint64_t *)(uintptr_t)WINDOW);
  DGF_KEEP(sum);
  CSR_WRITE(mstatus, CSR_READ(mstatus) & ~(uint64_t)MSTATUS_MPRV);
  dgf_mark_t end = dgf_mark();

  uint64_t itlb_misses = CSR_READ(mhpmcounter3);
  uint64_t dtlb_misses = CSR_READ(mhpmcounter4);
  uint64_t l2tlb_misses = CSR_READ(mhpmcounter5);
  uint64_t walks = CSR_READ(mhpmcounter6);
  uint64_t cached_walks = CSR_READ(mhpmcounter7);
  CSR_WRITE(satp, 0);
  __asm__ volatile("sfence.vma" : : : "memory");

  dgf_perf_report(end.cycle - start.cycle, end.instret - start.instret);
  DGF_REG64(DGF_PERF) = itlb_misses;
  DGF_REG64(DGF_PERF) = dtlb_misses;
  DGF_REG64(DGF_PERF) = l2tlb_misses;
  DGF_REG64(DGF_PERF) = walks;
  DGF_REG64(DGF_PERF) = cached_walks;

  if (sum != expected) return 1;
  /* every page is walked once at least, and the DTLB cannot hold them */
  if (dtlb_misses < PAGES || walks < PAGES / 2) return 2;
  return 0;
}
