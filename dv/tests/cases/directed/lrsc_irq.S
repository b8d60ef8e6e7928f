/*
 * Runs on the core testbench only: it needs the timer registers of the
 * device page.
 *
 * A trap or interrupt clears the reservation, so an SC that follows an
 * interrupt taken after its LR must fail. The timer sweeps across the loop
 * one cycle later each round.
 */
#include "dgf_test.h"

#define MTIP   (1 << IRQ_M_TIMER)
#define ROUNDS 64

  .text
  .globl main
main:
  la t0, lrsc_handler
  csrw mtvec, t0
  li s0, DGF_MTIMECMP
  li s1, DGF_MTIME
  li t0, -1
  sd t0, 0(s0)
  li t0, MTIP
  csrw mie, t0

  la a0, word
  li s3, 0
  li s4, 0
  li s5, 0

round:
  CHECK 1
  ld t0, 0(s1)
  add t0, t0, s5
  sd t0, 0(s0)
  mv s7, s4
  csrsi mstatus, MSTATUS_MIE

retry:
  li s6, 0
lr_point:
  lr.d t1, (a0)
  addi t1, t1, 1
  nop
  nop
  nop
  nop
  nop
  nop
sc_point:
  sc.d t2, t1, (a0)
  bnez s6, 5f
  bnez t2, retry
  j 6f
5:
  CHECK 2
  beqz t2, dgf_fail
  j retry
6:
  addi s3, s3, 1

  CHECK 3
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

  CHECK 4
  ld t0, 0(a0)
  bne t0, s3, dgf_fail
  EXPECT s3, ROUNDS
  csrw mie, zero
  PASS

/* flag an interrupt that lands after the LR and before the SC */
  .align 2
lrsc_handler:
  csrr s8, mcause
  li s9, (1 << 63) | IRQ_M_TIMER
  bne s8, s9, 9f
  csrr s8, mepc
  la s9, lr_point
  bleu s8, s9, 1f
  la s9, sc_point
  bgtu s8, s9, 1f
  li s6, 1
1:
  li s9, -1
  sd s9, 0(s0)
  addi s4, s4, 1
  li s10, 10000
2:
  csrr s9, mip
  andi s9, s9, MTIP
  beqz s9, 3f
  addi s10, s10, -1
  bnez s10, 2b
  li s11, 101
  j dgf_fail
9:
  li s11, 100
  j dgf_fail
3:
  mret

  .data
  .align 6
word:
  .dword 0
