/*
 * The branch-free filter never hides a branch. A block of the routine body
 * is called until the filter holds it, then fence.i follows a store that
 * puts a taken branch into that block. The branch must be found and
 * predicted again: the routine skips four increments, and its calls after
 * the first few mispredict no more than a handful of times. The bound fetch
 * checker also fails the run if a block that decode finds a branch in was
 * predicted with the filter's gating.
 */
#include "dgf_test.h"

#define TRIPS 40
#define BEQ_ZERO_16 0x00000863
#define EVENT_MISPREDICT 1
#define EVENT_FILTER_GATED 14

  .text
  .globl main
main:
  li t0, EVENT_FILTER_GATED
  csrw mhpmevent3, t0
  li t0, EVENT_MISPREDICT
  csrw mhpmevent4, t0
  csrw mhpmcounter3, zero
  csrw mcountinhibit, zero

  /* sixteen increments, the second eight in a block the filter takes */
  CHECK 1
  li s1, TRIPS
1:
  li a0, 0
  call body
  EXPECT a0, 16
  addi s1, s1, -1
  bnez s1, 1b

  CHECK 2
  csrr t0, mhpmcounter3
  beqz t0, dgf_fail

  /* a taken branch over four increments into the gated block */
  CHECK 3
  la t0, patched
  li t1, BEQ_ZERO_16
  sw t1, 0(t0)
  fence.i
  li a0, 0
  call body
  EXPECT a0, 12

  /* the branch is predicted again once the btb holds it */
  CHECK 4
  li s1, 8
1:
  li a0, 0
  call body
  addi s1, s1, -1
  bnez s1, 1b
  csrw mhpmcounter4, zero
  li s1, TRIPS
1:
  li a0, 0
  call body
  EXPECT a0, 12
  addi s1, s1, -1
  bnez s1, 1b
  csrr t0, mhpmcounter4
  li t1, 8
  bgeu t0, t1, dgf_fail
  PASS

  .balign 64
  .option push
  .option norvc
body:
  .rept 8
  addi a0, a0, 1
  .endr
patched:
  .rept 8
  addi a0, a0, 1
  .endr
  ret
  .option pop
