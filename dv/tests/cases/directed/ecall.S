#include "dgf_test.h"

  .text
  .globl main
main:
  CHECK 1
  EXPECT_TRAP 1f
2:
  ecall
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ECALL_M
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MSTATUS
  srli t0, t0, 11
  andi t0, t0, 3
  EXPECT t0, PRV_M

  CHECK 2
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  ecall
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MSTATUS
  srli t0, t0, 11
  andi t0, t0, 3
  EXPECT t0, PRV_S

  CHECK 3
  EXPECT_TRAP 1f
  ENTER_MODE PRV_U, 2f
2:
  ecall
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ECALL_U
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MSTATUS
  srli t0, t0, 11
  andi t0, t0, 3
  EXPECT t0, PRV_U

  /* ebreak, both encodings, from M and U */
  CHECK 4
  EXPECT_TRAP 1f
2:
  .option push
  .option norvc
  ebreak
  .option pop
  FAIL
1:
  EXPECT_MCAUSE CAUSE_BREAKPOINT
  EXPECT_MEPC 2b

  CHECK 5
  EXPECT_TRAP 1f
2:
  c.ebreak
  FAIL
1:
  EXPECT_MCAUSE CAUSE_BREAKPOINT
  EXPECT_MEPC 2b

  CHECK 6
  EXPECT_TRAP 1f
  ENTER_MODE PRV_U, 2f
2:
  c.ebreak
  FAIL
1:
  EXPECT_MCAUSE CAUSE_BREAKPOINT
  EXPECT_MEPC 2b

  /* registers survive the trap */
  CHECK 7
  li a0, 0x123456789abcdef0
  li a1, -7
  EXPECT_TRAP 1f
  ENTER_MODE PRV_U, 2f
2:
  addi a1, a1, 1
  ecall
  FAIL
1:
  EXPECT a1, -6
  EXPECT a0, 0x123456789abcdef0

  CHECK 8
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  EXPECT t0, 7
  PASS
