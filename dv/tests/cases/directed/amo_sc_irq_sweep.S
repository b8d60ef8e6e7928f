/*
 * Runs on the core testbench only: it needs the timer registers of the
 * device page.
 *
 * The timer is set to fire a little later each round, so over the rounds it
 * lands on every cycle of the AMOs and the LR/SC. Each must take effect
 * exactly once, whatever the interrupt does to it.
 */
#include "dgf_test.h"

#define MTIP   (1 << IRQ_M_TIMER)
#define ROUNDS 96

  .text
  .globl main
main:
  la t0, sweep_handler
  csrw mtvec, t0
  li s0, DGF_MTIMECMP
  li s1, DGF_MTIME
  li t0, -1
  sd t0, 0(s0)
  li t0, MTIP
  csrw mie, t0

  la s2, counters
  addi a0, s2, 16
  addi a1, s2, 8
  addi a2, s2, 12
  li s3, 0
  li s4, 0
  li s5, 0
  li s6, 1

round:
  ld t0, 0(s1)
  add t0, t0, s5
  sd t0, 0(s0)
  mv s7, s4
  csrsi mstatus, MSTATUS_MIE

  /* each old value must be the count before this round */
  CHECK 1
  amoadd.d t1, s6, (s2)
  bne t1, s3, dgf_fail
  CHECK 2
  amoadd.w t1, s6, (a1)
  sext.w t2, s3
  bne t1, t2, dgf_fail
  CHECK 3
  not t2, s3
  amoswap.w t1, t2, (a2)
  not t2, t1
  addi t2, t2, 1
  beqz s3, 5f
  bne t2, s3, dgf_fail
5:
  addi s3, s3, 1

  CHECK 4
6:
  lr.d t1, (a0)
  addi t1, t1, 1
  sc.d t2, t1, (a0)
  bnez t2, 6b
  bne t1, s3, dgf_fail

  /* this round's interrupt must have come */
  CHECK 5
  li t3, 100000
7:
  bne s4, s7, 8f
  addi t3, t3, -1
  bnez t3, 7b
  FAIL
8:
  csrci mstatus, MSTATUS_MIE
  addi s5, s5, 1
  li t0, ROUNDS
  bltu s5, t0, round

  CHECK 6
  ld t0, 0(s2)
  EXPECT t0, ROUNDS
  lw t0, 8(s2)
  EXPECT t0, ROUNDS
  ld t0, 16(s2)
  EXPECT t0, ROUNDS
  lw t0, 12(s2)
  not t0, t0
  EXPECT t0, ROUNDS - 1
  csrw mie, zero
  PASS

/* turn the timer off, count, and return once MTIP has dropped */
  .align 2
sweep_handler:
  csrr s8, mcause
  li s9, (1 << 63) | IRQ_M_TIMER
  bne s8, s9, 9f
  li s9, -1
  sd s9, 0(s0)
  addi s4, s4, 1
  li s10, 10000
1:
  csrr s9, mip
  andi s9, s9, MTIP
  beqz s9, 2f
  addi s10, s10, -1
  bnez s10, 1b
  li s11, 101
  j dgf_fail
9:
  li s11, 100
  j dgf_fail
2:
  mret

  .data
  .align 6
counters:
  .zero 24
