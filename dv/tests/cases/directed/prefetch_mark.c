/* near prefetches are used once each in a stream, and demand misses that follow leave no
   prefetch mark behind */
#include "dgf_test.h"

#define CSR_WRITE(csr, value) __asm__ volatile("csrw " #csr ", %0" : : "r"(value))
#define CSR_READ(csr)                                  \
  ({                                                   \
    uint64_t value_;                                   \
    __asm__ volatile("csrr %0, " #csr : "=r"(value_)); \
    value_;                                            \
  })

#define EVENT_NEAR 21
#define EVENT_FAR 22
#define EVENT_FIRST_HIT 23
#define EVENT_JOIN 24

#define PAGE 4096
#define LINE 64
#define MSHRS 10

/* Page numbers 0x88120 to 0x88123 and 0x89230 to 0x89239. No two of them, nor the program's
   own pages, agree in bits 9:0 or 5:0, so none shares a stream entry or a stride tag. */
#define STREAM_BASE 0x88120000ull
#define STREAM_PAGES 4
#define MISS_BASE 0x89230000

#define QUIET_TRIPS 4000
#define EPOCH 32

typedef struct {
  uint64_t near, far, first_hit, join;
} counts_t;

static counts_t read_counts(void) {
  counts_t counts;
  counts.near = CSR_READ(mhpmcounter3);
  counts.far = CSR_READ(mhpmcounter4);
  counts.first_hit = CSR_READ(mhpmcounter5);
  counts.join = CSR_READ(mhpmcounter6);
  return counts;
}

static void quiet(void) {
  uint64_t trips = QUIET_TRIPS;
  __asm__ volatile("1: addi %0, %0, -1\n\tbnez %0, 1b\n\tfence" : "+r"(trips) : : "memory");
}

/* Each load takes its address from the data of the one before, so the stream reads one line
   at a time and in order. The two shifts turn any word into zero in a form that rename does
   not take as a zero idiom. */
static uint64_t walk(uint64_t address, uint64_t end) {
  uint64_t word;
  __asm__ volatile(
      "1: ld %1, 0(%0)\n\t"
      "srli %1, %1, 63\n\t"
      "srli %1, %1, 1\n\t"
      "add %0, %0, %1\n\t"
      "addi %0, %0, 64\n\t"
      "bltu %0, %2, 1b"
      : "+r"(address), "=&r"(word)
      : "r"(end)
      : "memory");
  return address;
}

#define STRINGIFY(x) #x
#define TEXT(x) STRINGIFY(x)

/* Line 4k + 2 of page k, ten independent loads through one scratch register. The compiler
   then spills nothing here, because the misses of a spill to a cold stack line would train the
   stream table. */
static void miss_pages(void) {
  uint64_t word;
  __asm__ volatile(
      ".set miss_page, 0\n\t"
      ".rept " TEXT(MSHRS) "\n\t"
      "li %0, " TEXT(MISS_BASE) " + miss_page * " TEXT(PAGE)
      " + (4 * miss_page + 2) * " TEXT(LINE) "\n\t"
      "ld %0, 0(%0)\n\t"
      ".set miss_page, miss_page + 1\n\t"
      ".endr"
      : "=&r"(word)
      :
      : "memory");
}

int main(void) {
  CSR_WRITE(mhpmevent3, EVENT_NEAR);
  CSR_WRITE(mhpmevent4, EVENT_FAR);
  CSR_WRITE(mhpmevent5, EVENT_FIRST_HIT);
  CSR_WRITE(mhpmevent6, EVENT_JOIN);
  quiet();
  CSR_WRITE(mhpmcounter3, 0);
  CSR_WRITE(mhpmcounter4, 0);
  CSR_WRITE(mhpmcounter5, 0);
  CSR_WRITE(mhpmcounter6, 0);
  CSR_WRITE(mcountinhibit, 0);

  /* stream over cold pages */
  uint64_t end = walk(STREAM_BASE, STREAM_BASE + (STREAM_PAGES - 1) * PAGE);
  counts_t before_last = read_counts();
  end = walk(end, STREAM_BASE + STREAM_PAGES * PAGE);
  if (end != STREAM_BASE + STREAM_PAGES * PAGE) return 1;
  quiet();
  counts_t stream = read_counts();

  /* two whole epochs before the last page, so a wrong accuracy count has lowered the level */
  if (before_last.near < 2 * EPOCH) return 2;

  /* Every near target lies ahead in the page of its event, and the stream reads every line of
     that page, one load at a time. At most four lines then wait ahead of the load, fewer than
     the eight of the prefetched-line list, so every near prefetch is used exactly once. */
  uint64_t useful = stream.first_hit + stream.join;
  if (useful > stream.near) return 3;
  if (useful != stream.near) return 4;

  /* the level stays at 2, so the last page still sends far prefetches */
  if (stream.far == before_last.far) return 5;

  /* Every MSHR is taken by a demand miss, the first access to its page, so no table has a step.
     The second load of each line joins its MSHR or hits the filled line. */
  miss_pages();
  miss_pages();
  quiet();
  counts_t misses = read_counts();
  if (misses.near != stream.near) return 6;
  if (misses.join != stream.join) return 7;
  if (misses.first_hit != stream.first_hit) return 8;
  if (misses.far != stream.far) return 9;
  return 0;
}
