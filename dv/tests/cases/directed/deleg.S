#include "dgf_test.h"

#define SSIP (1 << IRQ_S_SOFT)

/* fail unless the recorded status register has field (mask) equal to value */
.macro EXPECT_STATUS field, mask, value
  TRAP_FIELD t5, \field
  li t6, \mask
  and t5, t5, t6
  li t6, \value
  bne t5, t6, dgf_fail
.endm

  .text
  .globl main
main:
  /* mret to S takes MIE from MPIE and leaves MPIE set */
  CHECK 1
  li t0, MSTATUS_MPIE
  csrs mstatus, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_STATUS DGF_TRAP_MSTATUS, MSTATUS_MPP | MSTATUS_MPIE | MSTATUS_MIE, (PRV_S << 11) | MSTATUS_MPIE

  CHECK 2
  li t0, MSTATUS_MPIE
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_STATUS DGF_TRAP_MSTATUS, MSTATUS_MPP | MSTATUS_MPIE | MSTATUS_MPRV, PRV_S << 11

  /* mret to M keeps MPRV and sets MPP to U */
  CHECK 3
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  ENTER_MODE PRV_M, 2f
2:
  csrr t0, mstatus
  li t1, MSTATUS_MPRV | MSTATUS_MPP
  and t0, t0, t1
  EXPECT t0, MSTATUS_MPRV
  li t0, MSTATUS_MPRV
  csrc mstatus, t0

  /* ecall from U delegated to S */
  CHECK 4
  li t0, (1 << CAUSE_ECALL_U)
  csrw medeleg, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_U, 2f
2:
  ecall
  FAIL
1:
  EXPECT_SCAUSE CAUSE_ECALL_U
  EXPECT_SEPC 2b
  EXPECT_STATUS DGF_TRAP_SSTATUS, MSTATUS_SPP, 0
  TRAP_FIELD t0, DGF_TRAP_SCOUNT
  EXPECT t0, 1
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  EXPECT t0, 2

  /* illegal instruction in S delegated to S; SIE moves to SPIE */
  CHECK 5
  li t0, (1 << CAUSE_ILLEGAL)
  csrw medeleg, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 3f
3:
  csrsi sstatus, MSTATUS_SIE
2:
  .word 0x00000057
  FAIL
1:
  EXPECT_SCAUSE CAUSE_ILLEGAL
  EXPECT_SEPC 2b
  EXPECT_STATUS DGF_TRAP_SSTATUS, MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE, MSTATUS_SPP | MSTATUS_SPIE

  /* the same cause in M-mode stays in M-mode */
  CHECK 6
  EXPECT_TRAP 1f
2:
  .word 0x00000057
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_SCOUNT
  EXPECT t0, 2
  csrw medeleg, zero

  /* sret to U: SIE from SPIE, SPIE set, SPP cleared */
  CHECK 7
  li t0, MSTATUS_SIE | MSTATUS_SPP
  csrc mstatus, t0
  li t0, MSTATUS_SPIE
  csrs mstatus, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 3f
3:
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  la t0, 2f
  csrw sepc, t0
  sret
2:
  ecall
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ECALL_U
  EXPECT_STATUS DGF_TRAP_MSTATUS, MSTATUS_MPP | MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE, MSTATUS_SPIE | MSTATUS_SIE

  /* sret to S */
  CHECK 8
  li t0, MSTATUS_SIE | MSTATUS_SPIE
  csrc mstatus, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 3f
3:
  li t0, MSTATUS_SPP
  csrs sstatus, t0
  la t0, 2f
  csrw sepc, t0
  sret
2:
  ecall
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_STATUS DGF_TRAP_MSTATUS, MSTATUS_MPP | MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE, (PRV_S << 11) | MSTATUS_SPIE

  /* supervisor software interrupt delegated to S */
  CHECK 9
  li t0, SSIP
  csrw mideleg, t0
  csrw mie, t0
  csrs mip, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 3f
3:
  csrsi sstatus, MSTATUS_SIE
2:
  nop
  j 3b
1:
  TRAP_FIELD t0, DGF_TRAP_SCAUSE
  li t1, (1 << 63) | IRQ_S_SOFT
  bne t0, t1, dgf_fail
  TRAP_FIELD t0, DGF_TRAP_SEPC
  la t1, 2b
  bne t0, t1, dgf_fail

  /* pending but delegated: not taken in M-mode */
  CHECK 10
  csrsi mstatus, MSTATUS_MIE
  nop
  nop
  csrci mstatus, MSTATUS_MIE
  li t0, SSIP
  csrc mip, t0

  /* not delegated: taken in M-mode as soon as MIE is set */
  CHECK 11
  csrw mideleg, zero
  li t0, SSIP
  csrs mip, t0
  EXPECT_TRAP 1f
  csrsi mstatus, MSTATUS_MIE
2:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  li t1, (1 << 63) | IRQ_S_SOFT
  bne t0, t1, dgf_fail
  EXPECT_MEPC 2b
  li t0, SSIP
  csrc mip, t0
  csrw mie, zero
  PASS
