#ifndef UBTB_MEASURE_H
#define UBTB_MEASURE_H

#define EVENT_MISPREDICT    1
#define EVENT_UBTB_HIT      28
#define EVENT_UBTB_OVERRIDE 29

/* counter 3 counts micro-BTB hits, 4 overrides, 5 mispredicts */
.macro UBTB_EVENTS
  li t0, EVENT_UBTB_HIT
  csrw mhpmevent3, t0
  li t0, EVENT_UBTB_OVERRIDE
  csrw mhpmevent4, t0
  li t0, EVENT_MISPREDICT
  csrw mhpmevent5, t0
  csrw mcountinhibit, zero
.endm

/*
 * Call routine with a0 = trips. s2, s3 and s4 get the cycles, hits and
 * overrides of the call. The routine may use a0 to a7 and t0 to t6 only.
 */
.macro RUN routine, trips
  li a0, \trips
  csrr s3, mhpmcounter3
  csrr s4, mhpmcounter4
  csrr s2, mcycle
  call \routine
  csrr t0, mcycle
  csrr t1, mhpmcounter3
  csrr t2, mhpmcounter4
  sub s2, t0, s2
  sub s3, t1, s3
  sub s4, t2, s4
.endm

/*
 * The difference between a long and a short run of one routine, in s5, s6
 * and s7, so that the entry, the exit and the counter reads cancel.
 */
.macro RUN_DELTA routine, short, long
  RUN \routine, \short
  mv s5, s2
  mv s6, s3
  mv s7, s4
  RUN \routine, \long
  sub s5, s2, s5
  sub s6, s3, s6
  sub s7, s4, s7
.endm

/* fail unless lo <= reg <= hi, unsigned; clobbers t6 */
.macro EXPECT_RANGE reg, lo, hi
  li t6, \lo
  bltu \reg, t6, dgf_fail
  li t6, \hi
  bltu t6, \reg, dgf_fail
.endm

/* log reg as the next perf line */
.macro REPORT reg
  li t6, DGF_PERF
  sd \reg, 0(t6)
.endm

#endif
