#include "dgf_test.h"

#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define VALUE     0x0f1e2d3c4b5a6978

/* set and clear MPRV while MPP holds U, then run two accesses in mode */
.macro AFTER_USER_MPRV mode, first, second
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  csrc mstatus, t0
  li a1, 0
  li a2, 0
  EXPECT_TRAP 1f
  ENTER_MODE \mode, 2f
2:
  \first
  \second
  ecall
1:
.endm

  .text
  .globl main
main:
  la t0, root_table
  li t1, GIGA_MAIN
  sd t1, 16(t0)
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  la a0, data

  /* S-mode loads of a supervisor page */
  CHECK 1
  AFTER_USER_MPRV PRV_S, "ld a1, 0(a0)", "ld a2, 8(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE
  EXPECT a2, ~VALUE

  /* LR and SC, which run at the head */
  CHECK 2
  AFTER_USER_MPRV PRV_S, "lr.d a1, (a0)", "sc.d a2, a1, (a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE
  EXPECT a2, 0

  /* a store */
  CHECK 3
  li a3, 0x77
  AFTER_USER_MPRV PRV_S, "sd a3, 16(a0)", "ld a2, 16(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a2, 0x77

  /* M-mode after the same CSR writes, untranslated */
  CHECK 4
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  csrc mstatus, t0
  ld a1, 0(a0)
  EXPECT a1, VALUE
  PASS

  .data
  .align 12
root_table:
  .zero 4096
data:
  .dword VALUE
  .dword ~VALUE
  .dword 0
