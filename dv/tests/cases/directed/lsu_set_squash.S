/*
 * Runs on the core testbench only, because it reads the programmable
 * counters.
 *
 * Two stores and a load of one store set, with a branch between the stores
 * that depends on a divide and follows a pseudo-random pattern. When the
 * branch skips the second store but is predicted to fall through, the
 * second store is fetched on the wrong path, becomes the youngest store of
 * the set, and the load behind it waits on it. The mispredict squashes
 * both. The refetched load must not wait on the squashed store's entry,
 * and it must still wait for the first store, so violations stop once the
 * set is trained.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define ROUNDS   96
#define TRAINING 6

  .text
  .globl main
main:
  COUNT_EVENTS EVENT_VIOLATION, EVENT_SET_WAIT, EVENT_MISPREDICT, 0, 0, 0
  la s0, target
  li s1, ROUNDS
  li s2, 0x2000
  li s8, 0xace1
  li s5, LATE_DIVIDEND
  li s6, LATE_DIVISOR
  li s7, (LATE_DIVIDEND / LATE_DIVISOR)
  li s9, 0

1:
  /* 16-bit lfsr, taps 16 14 13 11 */
  srli t0, s8, 0
  srli t1, s8, 2
  xor t0, t0, t1
  srli t1, s8, 3
  xor t0, t0, t1
  srli t1, s8, 5
  xor t0, t0, t1
  andi t0, t0, 1
  srli s8, s8, 1
  slli t0, t0, 15
  or s8, s8, t0

  /* the branch's condition and the stores' addresses come late */
  divu a3, s5, s6
  sub a3, a3, s7
  andi t2, s8, 1
  add t2, t2, a3
  LATE a0, s0
  addi s2, s2, 1
  sd s2, 0(a0)
  mv s9, s2
  bnez t2, 2f
  addi s2, s2, 1
  sd s2, 0(a0)
  mv s9, s2
2:
  ld a1, 0(s0)
  bne a1, s9, dgf_fail
  addi s1, s1, -1
  bnez s1, 1b

  CHECK 2
  csrr t0, mhpmcounter5
  beqz t0, dgf_fail
  CHECK 3
  csrr t0, mhpmcounter3
  EXPECT_RANGE t0, 1, TRAINING
  CHECK 4
  csrr t0, mhpmcounter4
  EXPECT_RANGE t0, ROUNDS - TRAINING, ROUNDS
  PASS

  .data
  .balign 64
target:
  .dword 0
