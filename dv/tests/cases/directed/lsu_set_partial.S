/*
 * Runs on the core testbench only, because it reads the programmable
 * counters.
 *
 * Partial overlap with a late store address: a word store into the upper
 * half of the dword that the next load reads, so the load merges the store
 * with the cache. Then two word stores fill one dword, the second with a
 * late address, so the trained load merges two stores. Last, a store whose
 * data comes late makes the load wait for its STD.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define ROUNDS   32
#define TRAINING 4
#define LOW_WORD 0x5a5a5a5a

  .text
  .globl main
main:
  COUNT_EVENTS EVENT_VIOLATION, EVENT_SET_WAIT, EVENT_DATA_WAIT, 0, 0, 0
  la s0, target
  li t0, LOW_WORD
  sw t0, 0(s0)

  /* upper word from the store, lower word from the cache */
  CHECK 1
  li s1, ROUNDS
  li s2, 0x70000000
1:
  LATE a0, s0
  addi s2, s2, 1
  sw s2, 4(a0)
  ld a1, 0(s0)
  slli t0, s2, 32
  li t1, LOW_WORD
  or t0, t0, t1
  bne a1, t0, dgf_fail
  addi s1, s1, -1
  bnez s1, 1b

  CHECK 2
  csrr s3, mhpmcounter3
  csrr s4, mhpmcounter4
  EXPECT_RANGE s3, 1, TRAINING
  EXPECT_RANGE s4, ROUNDS - TRAINING, ROUNDS

  /* both words from stores */
  CHECK 3
  li s1, ROUNDS
  li s5, 0x30000000
2:
  addi s5, s5, 3
  sw s5, 0(s0)
  LATE a0, s0
  addi s2, s2, 1
  sw s2, 4(a0)
  ld a1, 0(s0)
  slli t0, s2, 32
  slli t1, s5, 32
  srli t1, t1, 32
  or t0, t0, t1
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

  /* the address is ready and the data late */
  CHECK 5
  csrr s3, mhpmcounter5
  li s1, ROUNDS
3:
  LATE a0, s2
  sd a0, 0(s0)
  lh a1, 2(s0)
  slli t0, s2, 32
  srai t0, t0, 48
  bne a1, t0, dgf_fail
  addi s2, s2, 0x123
  addi s1, s1, -1
  bnez s1, 3b

  CHECK 6
  csrr t0, mhpmcounter5
  sub s3, t0, s3
  EXPECT_RANGE s3, ROUNDS - TRAINING, ROUNDS
  PASS

  .data
  .balign 64
target:
  .dword 0
