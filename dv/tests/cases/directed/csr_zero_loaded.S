/*
 * As review_csr_zero_idiom, but rs1 is zeroed by a load, which is no idiom.
 */
#include "dgf_test.h"

  .text
  .globl main
main:
  CHECK 1
  la t0, zero_word
  ld t1, 0(t0)
  EXPECT_TRAP 1f
2:
  csrrs a0, cycle, t1
  FAIL
1:
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC 2b
  PASS

  .data
  .align 3
zero_word:
  .dword 0
