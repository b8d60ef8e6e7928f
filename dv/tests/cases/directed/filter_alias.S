/*
 * The branch-free filter matches whole block addresses. Reset runs straight
 * through the blocks at 0x80000000 and 0x80000020, so both enter the filter.
 * Code at 0x80001000 then calls a routine at 0x80020000 twice, whose return
 * lies in the block at 0x80020020. That block address differs from
 * 0x80000020 only above bit 16, and the return must not be predicted with
 * the predictor arrays gated. The bound fetch checker fails the run if it
 * is.
 */
#include "dgf_test.h"

#define MAIN_AT   0x80001000
#define CALLEE_AT 0x80020000

  .text
  .balign 4096
  .globl main
main:
  li s2, CALLEE_AT
  jalr ra, 0(s2)
  jalr ra, 0(s2)

  CHECK 1
  EXPECT a0, 18

  /* the code lies where the case needs it */
  CHECK 2
  la t0, main
  EXPECT t0, MAIN_AT
  la t0, callee
  EXPECT t0, CALLEE_AT
  PASS

  .section .text.callee, "ax", @progbits
  .balign 0x20000
  .option push
  .option norvc
  .option norelax
callee:
  .rept 9
  addi a0, a0, 1
  .endr
  jalr x0, 0(ra)
  .option pop
