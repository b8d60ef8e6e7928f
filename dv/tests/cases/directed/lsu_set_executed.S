/*
 * Runs on the core testbench only, because it reads the programmable
 * counters.
 *
 * The same loop first with slow divides, which trains the store and the
 * load into one set, then with divides that exit early, so the store's
 * address is known long before the load is dispatched. A load that found
 * the set's entry still naming that store would wait for a STA that has
 * already executed. The next round's store address depends on the load,
 * so such a wait could not be ended by a later store and the test would
 * hang.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define ROUNDS   24
#define TRAINING 4
#define FAST     9

  .text
  .globl main
main:
  COUNT_EVENTS EVENT_VIOLATION, EVENT_SET_WAIT, 0, 0, 0, 0
  la s0, target
  li s2, 0x3000

  /* slow divides: rounds that train */
  CHECK 1
  li s5, LATE_DIVIDEND
  li s6, LATE_DIVISOR
  li s7, LATE_RESULT
  li s1, ROUNDS
  call body
  csrr s3, mhpmcounter3
  EXPECT_RANGE s3, 1, TRAINING

  /* fast divides: the store's address is ready early */
  CHECK 2
  li s5, (FAST * 9)
  li s6, 3
  li s7, FAST
  li s1, ROUNDS
  call body
  csrr t0, mhpmcounter3
  bne t0, s3, dgf_fail
  PASS

body:
  mv a1, s2
1:
  divu a0, s5, s6
  divu a0, a0, s6
  sub a0, a0, s7
  add a0, a0, s0
  sub t0, a1, s2
  add a0, a0, t0
  addi s2, s2, 1
  sd s2, 0(a0)
  .rept 48
  addi t3, t3, 1
  .endr
  ld a1, 0(s0)
  bne a1, s2, dgf_fail
  addi s1, s1, -1
  bnez s1, 1b
  ret

  .data
  .balign 64
target:
  .dword 0
