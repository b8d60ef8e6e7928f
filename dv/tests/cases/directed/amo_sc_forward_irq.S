/*
 * Runs on the core testbench only: it raises msip through the interrupt
 * control register of the device page, and it relies on every trap clearing
 * the reservation, which the privileged specification leaves open.
 *
 * An SC whose reservation was lost to an interrupt or to a trap between it
 * and its LR must fail, and a load right behind it must return memory, not
 * the SC's data.
 */
#include "dgf_test.h"

#define MSIP (1 << IRQ_M_SOFT)

.macro WAIT_MSIP value
  li t3, 10000
3:
  csrr t4, mip
  andi t4, t4, MSIP
  li t6, \value
  beq t4, t6, 4f
  addi t3, t3, -1
  bnez t3, 3b
  FAIL
4:
.endm

  .text
  .globl main
main:
  li s0, DGF_INT_CTRL
  la s1, words
  sd zero, 0(s0)
  li t0, MSIP
  csrw mie, t0

  /* the interrupt arrives between LR and SC */
  CHECK 1
  li t0, 100
  sd t0, 0(s1)
  li t0, DGF_INT_MSIP
  sd t0, 0(s0)
  WAIT_MSIP MSIP
  lr.d a0, (s1)
  EXPECT_TRAP 1f
  csrsi mstatus, MSTATUS_MIE
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  li t1, (1 << 63) | IRQ_M_SOFT
  bne t0, t1, dgf_fail
  li a2, 300
  sc.d t2, a2, (s1)
  ld a3, 0(s1)
  EXPECT a0, 100
  beqz t2, dgf_fail
  EXPECT a3, 100
  sd zero, 0(s0)
  WAIT_MSIP 0

  /* the same for words, then a retry that succeeds */
  CHECK 2
  li t0, 0x1234
  sw t0, 8(s1)
  addi s2, s1, 8
  li t0, DGF_INT_MSIP
  sd t0, 0(s0)
  WAIT_MSIP MSIP
  lr.w a0, (s2)
  EXPECT_TRAP 1f
  csrsi mstatus, MSTATUS_MIE
  FAIL
1:
  sd zero, 0(s0)
  WAIT_MSIP 0
  li a2, 0x5678
  sc.w t2, a2, (s2)
  lw a3, 0(s2)
  beqz t2, dgf_fail
  EXPECT a3, 0x1234
  lr.w a0, (s2)
  sc.w t2, a2, (s2)
  lw a3, 0(s2)
  bnez t2, dgf_fail
  EXPECT a3, 0x5678

  /* an ecall between LR and SC */
  CHECK 3
  li t0, 55
  sd t0, 16(s1)
  addi s2, s1, 16
  lr.d a0, (s2)
  EXPECT_TRAP 1f
  ecall
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ECALL_M
  li a2, 66
  sc.d t2, a2, (s2)
  ld a3, 0(s2)
  beqz t2, dgf_fail
  EXPECT a3, 55

  csrw mie, zero
  PASS

  .data
  .balign 64
words:
  .zero 64
