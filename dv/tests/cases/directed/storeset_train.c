/* a store whose address comes late and a younger load of its bytes: the first trips flush,
   and the predictor then holds the load for the store */
#include "dgf_test.h"

#define CSR_WRITE(csr, value) __asm__ volatile("csrw " #csr ", %0" : : "r"(value))
#define CSR_READ(csr)                                  \
  ({                                                   \
    uint64_t value_;                                   \
    __asm__ volatile("csrr %0, " #csr : "=r"(value_)); \
    value_;                                            \
  })

#define EVENT_VIOLATION 15
#define EVENT_SET_WAIT 16
#define EVENT_DATA_WAIT 17

#define TRIPS 200
#define VIOLATION_LIMIT 8

static volatile uint64_t cells[8];
static volatile uint64_t divisor_cell = 7;

static inline uint64_t late(uint64_t value, uint64_t divisor) {
  uint64_t quotient;
  __asm__ volatile("divu %0, %1, %2" : "=r"(quotient) : "r"(value * divisor), "r"(divisor));
  return quotient;
}

int main(void) {
  CSR_WRITE(mhpmevent3, EVENT_VIOLATION);
  CSR_WRITE(mhpmevent4, EVENT_SET_WAIT);
  CSR_WRITE(mhpmevent5, EVENT_DATA_WAIT);
  CSR_WRITE(mhpmcounter3, 0);
  CSR_WRITE(mhpmcounter4, 0);
  CSR_WRITE(mhpmcounter5, 0);
  CSR_WRITE(mcountinhibit, 0);

  uint64_t divisor = divisor_cell;
  uint64_t sum = 0;

  /* the store's index is zero, known only after the divide */
  for (uint64_t trip = 1; trip <= TRIPS; trip++) {
    uint64_t index = late(trip, divisor) - trip;
    cells[index] = trip;
    sum += cells[0];
  }
  if (sum != (uint64_t)TRIPS * (TRIPS + 1) / 2) return 1;

  uint64_t violations = CSR_READ(mhpmcounter3);
  uint64_t set_waits = CSR_READ(mhpmcounter4);
  if (violations == 0) return 2;
  if (violations > VIOLATION_LIMIT) return 3;
  if (set_waits < TRIPS / 2) return 4;

  /* the address is known at once and the data comes late */
  sum = 0;
  for (uint64_t trip = 1; trip <= TRIPS; trip++) {
    cells[1] = late(trip, divisor);
    sum += cells[1];
  }
  if (sum != (uint64_t)TRIPS * (TRIPS + 1) / 2) return 5;
  if (CSR_READ(mhpmcounter5) < TRIPS / 2) return 6;
  return 0;
}
