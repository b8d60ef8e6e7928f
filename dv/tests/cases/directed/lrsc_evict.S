/*
 * Runs on the core testbench only: Spike keeps the reservation across the
 * evicting loads.
 *
 * An LR, a wait longer than the time the reserved line is held, then loads
 * of sixteen more lines of the same D-cache set, which evict it. The SC
 * must fail and write nothing. A second round without the evicting loads
 * shows that the wait alone does not clear the reservation.
 */
#include "dgf_test.h"

#define HOLD_CYCLES 128
#define WAIT_CYCLES (4 * HOLD_CYCLES)
#define SET_STRIDE  4096
#define EVICTORS    16
#define START       0x600df00d600df00d
#define STORED      0x0bad0bad0bad0bad

.macro WAIT cycles
  csrr t0, mcycle
  li t1, \cycles
  add t1, t1, t0
1:
  csrr t0, mcycle
  bltu t0, t1, 1b
.endm

  .text
  .globl main
main:
  la s0, lines
  li t0, START
  sd t0, 0(s0)
  li s3, STORED

  /* the line is evicted between LR and SC */
  CHECK 1
  lr.d a1, (s0)
  WAIT WAIT_CYCLES
  li t2, EVICTORS
  mv t3, s0
2:
  li t0, SET_STRIDE
  add t3, t3, t0
  ld t0, 0(t3)
  addi t2, t2, -1
  bnez t2, 2b
  sc.d a2, s3, (s0)
  EXPECT a2, 1
  ld t0, 0(s0)
  EXPECT t0, START

  /* the same wait without the loads keeps the reservation */
  CHECK 2
  lr.d a1, (s0)
  WAIT WAIT_CYCLES
  sc.d a2, s3, (s0)
  EXPECT a2, 0
  ld t0, 0(s0)
  EXPECT t0, STORED
  PASS

  .bss
  .align 12
lines:
  .zero (EVICTORS + 1) * SET_STRIDE
