/*
 * csrrs and csrrc with rs1 != x0 attempt a write even when rs1 holds zero,
 * so on a read-only CSR they raise an illegal-instruction exception. Here
 * rs1 was zeroed by an idiom that rename may map to the zero register.
 */
#include "dgf_test.h"

  .text
  .globl main
main:
  CHECK 1
  li t1, 0
  EXPECT_TRAP 1f
2:
  csrrs a0, cycle, t1
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  CHECK 2
  xor t2, t2, t2
  EXPECT_TRAP 1f
2:
  csrrc a0, mhartid, t2
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b

  PASS
