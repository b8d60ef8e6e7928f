/*
 * Runs on the core testbench only: Spike traps every misaligned access,
 * and the program reads the programmable counters.
 *
 * A split store whose address comes from two divides, then a load of the
 * bytes of its lower doubleword only, in a loop of 32 rounds. The first
 * rounds flush the load and train the store-set predictor, and the later
 * rounds must wait for the store. The load is woken by the store's LO
 * pass, so it is never flushed by the store it waited on: between 1 and 4
 * violations, and at least 28 store-set waits. A second loop does the
 * same with a load of the upper doubleword's bytes.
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
  li s2, 0x1000

  CHECK 1
  li s1, ROUNDS
1:
  LATE a0, s0
  addi s2, s2, 1
  sd s2, 4(a0)
  lw a1, 4(s0)
  sext.w t0, s2
  bne a1, t0, dgf_fail
  addi s1, s1, -1
  bnez s1, 1b

  CHECK 2
  csrr s3, mhpmcounter3
  csrr s4, mhpmcounter4
  EXPECT_RANGE s3, 1, TRAINING
  EXPECT_RANGE s4, ROUNDS - TRAINING, ROUNDS

  CHECK 3
  li s1, ROUNDS
2:
  LATE a0, s0
  addi s2, s2, 1
  sd s2, 4(a0)
  lw a1, 8(s0)
  srai t0, s2, 32
  bne a1, t0, dgf_fail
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
  .dword 0
