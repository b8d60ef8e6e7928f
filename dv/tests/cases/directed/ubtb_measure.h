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
 * and s7. Fetch runs ahead of the counter reads, so the first blocks of a
 * run are counted in the window before it and the blocks after a run in
 * its own window. Two runs of one trip go before and after each measured
 * run, so that both see the same neighbours and the edges cancel.
 */
.macro RUN_DELTA routine, short, long
  RUN \routine, 1
  RUN \routine, 1
  RUN \routine, \short
  mv s5, s2
  mv s6, s3
  mv s7, s4
  RUN \routine, 1
  RUN \routine, 1
  RUN \routine, \long
  addi sp, sp, -32
  sd s2, 0(sp)
  sd s3, 8(sp)
  sd s4, 16(sp)
  RUN \routine, 1
  RUN \routine, 1
  ld t3, 0(sp)
  ld t4, 8(sp)
  ld t5, 16(sp)
  addi sp, sp, 32
  sub s5, t3, s5
  sub s6, t4, s6
  sub s7, t5, s7
.endm

/* fail unless lo <= reg <= hi, signed; clobbers t6 */
.macro EXPECT_RANGE reg, lo, hi
  li t6, \lo
  blt \reg, t6, dgf_fail
  li t6, \hi
  blt t6, \reg, dgf_fail
.endm

/*
 * Event counts of a window. Fetch runs ahead of the counter reads and the
 * events count wrong-path blocks too, so the edges of two windows differ
 * by a few blocks, more when the back end is slower than fetch. A count
 * must be within 5 percent of its value, plus EVENT_SLACK.
 */
#define EVENT_SLACK 16
.macro EXPECT_EVENTS reg, value
  EXPECT_RANGE \reg, ((\value) - (\value) / 20 - EVENT_SLACK), ((\value) + (\value) / 20 + EVENT_SLACK)
.endm

/* log reg as the next perf line */
.macro REPORT reg
  li t6, DGF_PERF
  sd \reg, 0(t6)
.endm

#endif
