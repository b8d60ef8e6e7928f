#include "dgf_test.h"

  .text
  .globl main
main:
  /* zero parcel */
  CHECK 1
  EXPECT_TRAP 1f
2:
  .half 0x0000
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  /* c.lui with a zero immediate is reserved */
  CHECK 2
  EXPECT_TRAP 1f
2:
  .half 0x6081
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  /* vector opcode, not implemented */
  CHECK 3
  EXPECT_TRAP 1f
2:
  .word 0x00000057
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  /* write to a read-only counter */
  CHECK 4
  EXPECT_TRAP 1f
2:
  csrw cycle, zero
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  /* write to mhartid */
  CHECK 5
  EXPECT_TRAP 1f
2:
  csrw mhartid, zero
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  /* floating point with FS off */
  CHECK 6
  li t0, MSTATUS_FS
  csrc mstatus, t0
  EXPECT_TRAP 1f
2:
  fadd.d f1, f2, f3
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  CHECK 7
  EXPECT_TRAP 1f
2:
  fld f4, 0(sp)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  CHECK 8
  EXPECT_TRAP 1f
2:
  csrr a0, fcsr
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  li t0, (MSTATUS_FS & (MSTATUS_FS >> 1))
  csrs mstatus, t0
  fadd.d f1, f2, f3

  /* M-mode CSR from S-mode */
  CHECK 9
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  csrr a0, mstatus
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  /* mret from S-mode */
  CHECK 10
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  mret
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  /* sret and S-mode CSRs from U-mode */
  CHECK 11
  EXPECT_TRAP 1f
  ENTER_MODE PRV_U, 2f
2:
  sret
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  CHECK 12
  EXPECT_TRAP 1f
  ENTER_MODE PRV_U, 2f
2:
  csrr a0, sstatus
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  /* sret with TSR and sfence.vma with TVM */
  CHECK 13
  li t0, (1 << 22)
  csrs mstatus, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  sret
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  li t0, (1 << 22)
  csrc mstatus, t0
  CHECK 14
  li t0, (1 << 20)
  csrs mstatus, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  sfence.vma
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  CHECK 15
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  csrr a0, satp
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  li t0, (1 << 20)
  csrc mstatus, t0

  /* every trap above was counted once */
  CHECK 16
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  EXPECT t0, 15
  PASS
