/*
 * Runs on the core testbench only, because Spike's programmable counters
 * count nothing and its mcycle does not follow the clock.
 *
 * A csrrs or csrrc of a counter reads it four cycles before its write takes
 * effect, and must still leave the count as if the bits it changes had
 * been changed without a pause. The mask t3 holds 0 loaded from memory, so
 * rename cannot take it for x0 and every csrrs and csrrc writes.
 *
 * mcycle is checked against time, which reads the mtime input (one count a
 * clock) in the cycle the read executes. A pair of reads, mcycle then time,
 * is taken before and after the writes. Every CSR access issues at the ROB
 * head, so the two advances differ only by the difference between the gaps
 * inside the two pairs, which run the same two instructions, each pair
 * inside one fetch block. CYCLE_SLACK allows 2 cycles for a stall in one.
 * A write that drops its window loses at least four cycles.
 *
 * mhpmcounter3 and mhpmcounter4 count filled dispatch slots (event 30),
 * and each mcountinhibit write stops or starts both in the same cycle, so
 * after writes to mhpmcounter3 alone both must have advanced by the same
 * count.
 *
 * A csrrs and a csrrc with bit 62 must set and clear it while the count
 * goes on. A csrw writes its value as it is, so the csrr behind it reads
 * the value plus the clocks since the write, WINDOW fewer than a csrr
 * behind a csrrs in the same place finds above the value that csrrs read.
 * The check accepts WINDOW - 1 to WINDOW + 2, for the write's own cycle,
 * which the rule counts, and a cycle of jitter either way.
 *
 * The body runs twice, on a cold and a warm I-cache, and each case logs
 * its two figures as perf lines before it is checked.
 */
#include "dgf_test.h"

#define WRITES           32
#define CYCLE_SLACK      2
#define WINDOW           4
#define PASSES           2
#define EVENT_FILLED     30
#define INHIBIT_ALL      0x1fd
#define HIGH_BIT         62
#define WRITTEN_CYCLE    0x10000000000

/* mcycle and time, one after the other */
.macro STAMP cycle, time
  csrr \cycle, mcycle
  csrr \time, time
.endm

.macro LOG reg
  li t6, DGF_PERF
  sd \reg, 0(t6)
.endm

/* mhpmcounter3 and mhpmcounter4 with both stopped */
.macro EVENT_STAMP first, second
  csrw mcountinhibit, s3
  csrr \first, mhpmcounter3
  csrr \second, mhpmcounter4
  csrw mcountinhibit, zero
.endm

  .text
  .globl main
main:
  csrw mcountinhibit, zero
  la t0, zero_mask
  ld t3, 0(t0)
  li s0, PASSES
  li s2, WRITTEN_CYCLE
  li s3, INHIBIT_ALL
  li s4, 1
  slli s4, s4, HIGH_BIT
  li t0, EVENT_FILLED
  csrw mhpmevent3, t0
  csrw mhpmevent4, t0

body:
  /* mcycle advances with time across csrrs */
  CHECK 1
  .balign 64
  STAMP a0, a1
  .rept WRITES
  csrrs zero, mcycle, t3
  .endr
  STAMP a2, a3
  sub a4, a2, a0
  sub a5, a3, a1
  jal check_close

  /* the same across csrrc */
  CHECK 2
  .balign 64
  STAMP a0, a1
  .rept WRITES
  csrrc zero, mcycle, t3
  .endr
  STAMP a2, a3
  sub a4, a2, a0
  sub a5, a3, a1
  jal check_close

  /* mhpmcounter3 keeps pace with mhpmcounter4 across csrrs */
  CHECK 3
  .balign 64
  EVENT_STAMP a0, a1
  .rept WRITES
  csrrs zero, mhpmcounter3, t3
  .endr
  EVENT_STAMP a2, a3
  sub a4, a2, a0
  sub a5, a3, a1
  jal check_equal

  /* the same across csrrc */
  CHECK 4
  .balign 64
  EVENT_STAMP a0, a1
  .rept WRITES
  csrrc zero, mhpmcounter3, t3
  .endr
  EVENT_STAMP a2, a3
  sub a4, a2, a0
  sub a5, a3, a1
  jal check_equal

  /* bit 62 set by csrrs, with the count going on */
  CHECK 5
  .balign 64
  STAMP a0, a1
  csrrs zero, mcycle, s4
  STAMP a2, a3
  or a0, a0, s4
  sub a4, a2, a0
  sub a5, a3, a1
  jal check_close

  /* and cleared by csrrc */
  CHECK 6
  .balign 64
  STAMP a0, a1
  csrrc zero, mcycle, s4
  STAMP a2, a3
  andn a0, a0, s4
  sub a4, a2, a0
  sub a5, a3, a1
  jal check_close

  /* csrw writes its value as it is, against a csrrs that keeps its window */
  CHECK 7
  .balign 64
  csrrs a0, mcycle, t3
  csrr a2, mcycle
  .balign 64
  csrw mcycle, s2
  csrr a3, mcycle
  sub a4, a2, a0
  sub a5, a3, s2
  LOG a4
  LOG a5
  blez a5, dgf_fail
  sub t0, a4, a5
  li t1, WINDOW - 1
  blt t0, t1, dgf_fail
  li t1, WINDOW + 2
  bgt t0, t1, dgf_fail

  addi s0, s0, -1
  beqz s0, 1f
  j body
1:
  PASS

/* fail unless a4 and a5 lie within CYCLE_SLACK of each other */
check_close:
  LOG a4
  LOG a5
  sub t0, a4, a5
  bgez t0, 1f
  neg t0, t0
1:
  li t1, CYCLE_SLACK
  bgtu t0, t1, dgf_fail
  ret

/* fail unless a4 equals a5 and the event counted once a write at least */
check_equal:
  LOG a4
  LOG a5
  bne a4, a5, dgf_fail
  li t1, WRITES
  bltu a5, t1, dgf_fail
  ret

  .section .rodata
  .balign 8
zero_mask:
  .dword 0
