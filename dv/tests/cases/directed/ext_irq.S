/*
 * Runs on the core testbench only: Spike has no interrupt control register
 * on the device page.
 */
#include "dgf_test.h"

#define IRQ(n) ((1 << 63) | (n))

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

/* drive the interrupt wires and wait for mip to follow */
.macro DRIVE wires, mask, value
  li t0, \wires
  sd t0, 0(s0)
  WAIT_MIP \mask, \value
.endm

/* enable MIE and expect interrupt cause at once */
.macro TAKE cause
  EXPECT_TRAP 1f
  csrsi mstatus, MSTATUS_MIE
2:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  li t1, IRQ(\cause)
  bne t0, t1, dgf_fail
  EXPECT_MEPC 2b
.endm

#define MSIP (1 << IRQ_M_SOFT)
#define MTIP (1 << IRQ_M_TIMER)
#define SEIP (1 << IRQ_S_EXT)
#define MEIP (1 << IRQ_M_EXT)
#define ALL  (MSIP | MTIP | SEIP | MEIP)

  .text
  .globl main
main:
  li s0, DGF_INT_CTRL
  li s1, DGF_MTIMECMP
  li t0, -1
  sd t0, 0(s1)
  sd zero, 0(s0)

  /* each source alone */
  CHECK 1
  li t0, MEIP
  csrw mie, t0
  DRIVE DGF_INT_MEIP, ALL, MEIP
  TAKE IRQ_M_EXT
  DRIVE 0, ALL, 0

  CHECK 2
  li t0, MSIP
  csrw mie, t0
  DRIVE DGF_INT_MSIP, ALL, MSIP
  TAKE IRQ_M_SOFT
  DRIVE 0, ALL, 0

  CHECK 3
  li t0, SEIP
  csrw mie, t0
  DRIVE DGF_INT_SEIP, ALL, SEIP
  TAKE IRQ_S_EXT
  DRIVE 0, ALL, 0

  /* supervisor external delegated, taken in S-mode */
  CHECK 4
  li t0, SEIP
  csrw mideleg, t0
  DRIVE DGF_INT_SEIP, ALL, SEIP
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 5f
5:
  csrsi sstatus, MSTATUS_SIE
2:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_SCAUSE
  li t1, IRQ(IRQ_S_EXT)
  bne t0, t1, dgf_fail
  EXPECT_SEPC 2b
  DRIVE 0, ALL, 0
  csrw mideleg, zero

  /* all four at once come in priority order */
  CHECK 5
  li t0, ALL
  csrw mie, t0
  sd zero, 0(s1)
  DRIVE DGF_INT_MEIP | DGF_INT_MSIP | DGF_INT_SEIP, ALL, ALL
  CHECK 6
  TAKE IRQ_M_EXT
  DRIVE DGF_INT_MSIP | DGF_INT_SEIP, ALL, MSIP | MTIP | SEIP
  CHECK 7
  TAKE IRQ_M_SOFT
  DRIVE DGF_INT_SEIP, ALL, MTIP | SEIP
  CHECK 8
  TAKE IRQ_M_TIMER
  li t0, -1
  sd t0, 0(s1)
  WAIT_MIP ALL, SEIP
  CHECK 9
  TAKE IRQ_S_EXT
  DRIVE 0, ALL, 0

  csrw mie, zero
  PASS
