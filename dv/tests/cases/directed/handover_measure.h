#ifndef HANDOVER_MEASURE_H
#define HANDOVER_MEASURE_H

/* slot events of mhpmevent */
#define EVENT_SLOT_FILLED   30
#define EVENT_SLOT_REDIRECT 31
#define EVENT_SLOT_EMPTY    32
#define EVENT_SLOT_RECORD   46

/* fields of a result record, mcycle first, then mhpmcounter3 to 8 */
#define RESULT_CYCLES 0
#define RESULT_EVENT3 8
#define RESULT_EVENT4 16
#define RESULT_EVENT5 24
#define RESULT_EVENT6 32
#define RESULT_EVENT7 40
#define RESULT_EVENT8 48
#define RESULT_SIZE   56

/* counters 3 to 8 count the six events, starting now */
.macro SELECT_EVENTS e3, e4, e5, e6, e7, e8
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
  csrw mcountinhibit, zero
.endm

.macro READ_COUNTER csr, field
  csrr t1, \csr
  sd t1, \field(t0)
.endm

.macro DIFF_COUNTER csr, field
  csrr t1, \csr
  ld t2, \field(t0)
  sub t1, t1, t2
  sd t1, \field(t0)
.endm

/*
 * Call routine with a7 = trips and leave the advance of mcycle and of the
 * six counters over the call in the record at result. The routine may use
 * a0 to a7 and t0 to t6 only.
 */
.macro MEASURE routine, trips, result
  la t0, \result
  READ_COUNTER mhpmcounter3, RESULT_EVENT3
  READ_COUNTER mhpmcounter4, RESULT_EVENT4
  READ_COUNTER mhpmcounter5, RESULT_EVENT5
  READ_COUNTER mhpmcounter6, RESULT_EVENT6
  READ_COUNTER mhpmcounter7, RESULT_EVENT7
  READ_COUNTER mhpmcounter8, RESULT_EVENT8
  READ_COUNTER mcycle, RESULT_CYCLES
  li a7, \trips
  call \routine
  la t0, \result
  DIFF_COUNTER mcycle, RESULT_CYCLES
  DIFF_COUNTER mhpmcounter3, RESULT_EVENT3
  DIFF_COUNTER mhpmcounter4, RESULT_EVENT4
  DIFF_COUNTER mhpmcounter5, RESULT_EVENT5
  DIFF_COUNTER mhpmcounter6, RESULT_EVENT6
  DIFF_COUNTER mhpmcounter7, RESULT_EVENT7
  DIFF_COUNTER mhpmcounter8, RESULT_EVENT8
.endm

/* reg = field of the long run less the same field of the short run */
.macro DELTA reg, long, short, field
  la t0, \long
  ld \reg, \field(t0)
  la t0, \short
  ld t1, \field(t0)
  sub \reg, \reg, t1
.endm

/* fail unless lo <= reg <= hi, signed; clobbers t6 */
.macro EXPECT_WITHIN reg, lo, hi
  li t6, \lo
  blt \reg, t6, dgf_fail
  li t6, \hi
  blt t6, \reg, dgf_fail
.endm

/* log reg as the next perf line */
.macro REPORT reg
  li t6, DGF_PERF
  sd \reg, 0(t6)
.endm

#endif
