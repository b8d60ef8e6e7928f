/*
 * Runs on the core testbench only: it needs the timer and interrupt control
 * registers of the device page.
 */
#include "dgf_test.h"

#define MTIP (1 << IRQ_M_TIMER)
#define MEIP (1 << IRQ_M_EXT)

.macro WAIT_MIP mask, value
  li t3, 10000
3:
  csrr t4, mip
  li t6, \mask
  and t4, t4, t6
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
  li s0, DGF_MTIMECMP
  li s1, DGF_MTIME
  li s2, DGF_INT_CTRL
  li t0, -1
  sd t0, 0(s0)
  sd zero, 0(s2)

  /* the timer wakes wfi with MIE clear, and no trap follows */
  CHECK 1
  li t0, MTIP
  csrw mie, t0
  ld t0, 0(s1)
  addi t0, t0, 500
  sd t0, 0(s0)
  wfi
  WAIT_MIP MTIP, MTIP
  li t0, -1
  sd t0, 0(s0)
  WAIT_MIP MTIP, 0

  /* with MIE set the interrupt is taken after the wfi */
  CHECK 2
  ld t0, 0(s1)
  addi t0, t0, 500
  sd t0, 0(s0)
  EXPECT_TRAP 1f
  csrsi mstatus, MSTATUS_MIE
5:
  wfi
  li t1, 100000
6:
  addi t1, t1, -1
  bnez t1, 6b
2:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  li t1, (1 << 63) | IRQ_M_TIMER
  bne t0, t1, dgf_fail
  TRAP_FIELD t0, DGF_TRAP_MEPC
  la t1, 5b
  bltu t0, t1, dgf_fail
  la t1, 2b
  bgtu t0, t1, dgf_fail
  li t0, -1
  sd t0, 0(s0)
  WAIT_MIP MTIP, 0

  /* an external interrupt wakes it */
  CHECK 3
  li t0, MEIP
  csrw mie, t0
  li t0, DGF_INT_MEIP
  sd t0, 0(s2)
  wfi
  WAIT_MIP MEIP, MEIP
  sd zero, 0(s2)
  WAIT_MIP MEIP, 0

  /* wfi in S-mode, woken by an M-mode interrupt */
  CHECK 4
  li t0, MTIP
  csrw mie, t0
  ld t0, 0(s1)
  addi t0, t0, 500
  sd t0, 0(s0)
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 5f
5:
  wfi
  li t1, 100000
6:
  addi t1, t1, -1
  bnez t1, 6b
2:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  li t1, (1 << 63) | IRQ_M_TIMER
  bne t0, t1, dgf_fail
  TRAP_FIELD t0, DGF_TRAP_MEPC
  la t1, 5b
  bltu t0, t1, dgf_fail
  la t1, 2b
  bgtu t0, t1, dgf_fail
  li t0, -1
  sd t0, 0(s0)
  WAIT_MIP MTIP, 0

  csrw mie, zero
  PASS
