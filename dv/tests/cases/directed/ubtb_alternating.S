/*
 * Runs on the core testbench only, because it reads the micro-BTB events.
 *
 * A branch at the end of block A follows a fixed pattern, taken to the
 * loop branch in block B or falling through into B. The loop branch hits
 * the micro-BTB on every trip. By the training rules of the micro-BTB, a
 * direction override only decrements the entry's counter:
 *
 *   taken, not taken:         the counter settles between 1 and 2 or
 *                             between 0 and 1, by its history. Each pair
 *                             counts event 28 once for A and twice for B
 *                             and event 29 twice for A in the first case,
 *                             and event 28 twice for B and event 29 once
 *                             for A in the second.
 *   taken, taken, not taken:  the counter saturates, and each period
 *                             counts event 28 three times for A and three
 *                             times for B, and event 29 once.
 *
 * An entry invalidated on each not-taken trip would count as the first
 * case of the first pattern, but five hits and two overrides a period for
 * the second. The figures are differences between runs of LONG and SHORT
 * trips, reported as perf lines (hits, overrides, cycles) for each
 * pattern.
 */
#include "dgf_test.h"
#include "ubtb_measure.h"

#define SHORT   60
#define LONG    660
#define TRIPS   (LONG - SHORT)

/* pattern: ring of width bits, taken while its low bit is set */
.macro PATTERN ring, width
  li a1, \ring
  li a2, (\width - 1)
  li a3, ((1 << \width) - 1)
.endm

  .text
  .globl main
main:
  UBTB_EVENTS

  CHECK 1
  PATTERN 0x1, 2
  RUN alternate, SHORT
  RUN_DELTA alternate, SHORT, LONG
  REPORT s6
  REPORT s7
  REPORT s5
  sub t0, s6, s7
  EXPECT_EVENTS t0, (TRIPS / 2)
  CHECK 2
  li t0, (5 * TRIPS / 4)
  ble s6, t0, 1f
  EXPECT_EVENTS s6, (3 * TRIPS / 2)
  j 2f
1:
  EXPECT_EVENTS s6, TRIPS
2:

  CHECK 3
  PATTERN 0x3, 3
  RUN alternate, SHORT
  RUN_DELTA alternate, SHORT, LONG
  REPORT s6
  REPORT s7
  REPORT s5
  EXPECT_EVENTS s6, (2 * TRIPS)
  CHECK 4
  EXPECT_EVENTS s7, (TRIPS / 3)
  PASS

/* a0 trips; a4 counts the not-taken trips */
  .option push
  .option norvc
  .balign 32
alternate:
  mv t2, a1
  li a4, 0
  j 1f

  .balign 32
1:
  slli t3, t2, 1
  srl t4, t2, a2
  or t2, t3, t4
  and t2, t2, a3
  andi t5, t2, 1
  addi a0, a0, -1
  bnez t5, 2f

  .balign 32
  addi a4, a4, 1
2:
  bnez a0, 1b
  ret
  .option pop
