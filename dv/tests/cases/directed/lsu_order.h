#ifndef LSU_ORDER_H
#define LSU_ORDER_H

/* event numbers of mhpmevent */
#define EVENT_MISPREDICT      1
#define EVENT_VIOLATION       15
#define EVENT_SET_WAIT        16
#define EVENT_DATA_WAIT       17

/* two dependent divides that take the long path, with a known quotient */
#define LATE_DIVIDEND 0x7123456789abcdef
#define LATE_DIVISOR  3
#define LATE_RESULT   ((LATE_DIVIDEND / LATE_DIVISOR) / LATE_DIVISOR)

/* mhpmcounter3 to 8 count these events from zero */
.macro COUNT_EVENTS e3, e4, e5, e6, e7, e8
  li t0, \e3
  csrw mhpmevent3, t0
  li t0, \e4
  csrw mhpmevent4, t0
  li t0, \e5
  csrw mhpmevent5, t0
  li t0, \e6
  csrw mhpmevent6, t0
  li t0, \e7
  csrw mhpmevent7, t0
  li t0, \e8
  csrw mhpmevent8, t0
  csrw mhpmcounter3, zero
  csrw mhpmcounter4, zero
  csrw mhpmcounter5, zero
  csrw mhpmcounter6, zero
  csrw mhpmcounter7, zero
  csrw mhpmcounter8, zero
  csrw mcountinhibit, zero
.endm

/* rd = src, available only after two divides; clobbers t4 to t6 */
.macro LATE rd, src
  li t4, LATE_DIVIDEND
  li t5, LATE_DIVISOR
  divu t4, t4, t5
  divu t4, t4, t5
  li t6, LATE_RESULT
  sub t4, t4, t6
  add \rd, \src, t4
.endm

/* fail unless low <= reg <= high, unsigned; clobbers t6 */
.macro EXPECT_RANGE reg, low, high
  li t6, \low
  bltu \reg, t6, dgf_fail
  li t6, \high
  bgtu \reg, t6, dgf_fail
.endm

#endif
