/*
 * Runs on the core testbench only, because it reads the programmable
 * counters.
 *
 * A store whose address comes from two divides writes the bytes that the
 * next load reads with its address ready. The first rounds run the load
 * early and flush it, which trains the store-set predictor. The later rounds
 * must wait by prediction instead. The second loop has two stores to the
 * same bytes, and the younger one gets its address first, so the load must
 * also wait for the older store of its set.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define ROUNDS   32
#define TRAINING 4

  .text
  .globl main
main:
  COUNT_EVENTS EVENT_VIOLATION, EVENT_SET_WAIT, EVENT_DATA_WAIT, 0, 0, 0
  la s0, target

  /* one store */
  CHECK 1
  li s1, ROUNDS
  li s2, 0x1000
1:
  LATE a0, s0
  addi s2, s2, 1
  sd s2, 0(a0)
  ld a1, 0(s0)
  bne a1, s2, dgf_fail
  addi s1, s1, -1
  bnez s1, 1b

  CHECK 2
  csrr s3, mhpmcounter3
  csrr s4, mhpmcounter4
  EXPECT_RANGE s3, 1, TRAINING
  EXPECT_RANGE s4, ROUNDS - TRAINING, ROUNDS

  /* two stores of one set, the younger address first */
  CHECK 3
  li s1, ROUNDS
  li s5, LATE_DIVIDEND
  li s6, LATE_DIVISOR
  li s7, (LATE_DIVIDEND / LATE_DIVISOR)
2:
  divu a2, s5, s6
  sub a2, a2, s7
  add a2, a2, s0
  LATE a0, s0
  addi s2, s2, 1
  sd s2, 0(a0)
  addi s2, s2, 1
  sd s2, 0(a2)
  ld a1, 0(s0)
  bne a1, s2, dgf_fail
  addi s1, s1, -1
  bnez s1, 2b

  CHECK 4
  csrr t0, mhpmcounter3
  sub s3, t0, s3
  csrr t0, mhpmcounter4
  sub s4, t0, s4
  EXPECT_RANGE s3, 1, TRAINING
  EXPECT_RANGE s4, ROUNDS - TRAINING, ROUNDS
  PASS

  .data
  .balign 64
target:
  .dword 0
