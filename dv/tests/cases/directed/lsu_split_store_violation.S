/*
 * Runs on the core testbench only: Spike traps misaligned stores, and the
 * test reads the programmable counters.
 *
 * A misaligned doubleword store whose address comes late, then a younger
 * load with its address ready that reads only the bytes of the store's
 * second half. The load runs first, so the second half's address search
 * must mark it. Every byte offset is tried within a line, across a line
 * and across a page. Each step has its own code, so no step trains the
 * predictor for another.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define FILL 0x1122334455667788

/* store at base + offset, load the doubleword at base + 8 */
.macro STEP number, base, offset
  CHECK \number
  la s0, \base
  li t0, FILL
  sd t0, 0(s0)
  sd t0, 8(s0)
  fence
  li s2, (0x0f1e2d3c4b5a6978 + (\number << 8))
  LATE a0, s0
  sd s2, \offset(a0)
  ld a1, 8(s0)

  /* low offset bytes of the load come from the store's top bytes */
  srli t1, s2, (64 - 8 * \offset)
  li t2, FILL
  srli t2, t2, (8 * \offset)
  slli t2, t2, (8 * \offset)
  or t1, t1, t2
  bne a1, t1, dgf_fail
.endm

  .text
  .globl main
main:
  COUNT_EVENTS EVENT_VIOLATION, 0, 0, 0, 0, 0
  STEP 1, in_line, 1
  STEP 2, in_line, 2
  STEP 3, in_line, 3
  STEP 4, in_line, 4
  STEP 5, in_line, 5
  STEP 6, in_line, 6
  STEP 7, in_line, 7
  STEP 8, across_line, 3
  STEP 9, across_line, 6
  STEP 10, across_page, 2
  STEP 11, across_page, 5

  CHECK 12
  csrr t0, mhpmcounter3
  beqz t0, dgf_fail
  PASS

  .data
  .balign 64
in_line:
  .zero 64
  .balign 4096
  .zero 4096 - 72
across_line:
  .zero 64
  .balign 4096
  .zero 4096 - 8
across_page:
  .zero 16
