/*
 * A 32-bit instruction at the last halfword of main memory, with the
 * filter matching whole block addresses. The last block of main memory is
 * written with fifteen compressed increments and the first half of a
 * 32-bit increment, whose second half would lie past the end, and is
 * called. Its fetch faults at that instruction after the fifteen
 * increments. A routine whose return lies in a block with the same low
 * block address bits is then called twice, and the return must not be
 * predicted with the predictor arrays gated, which the bound fetch
 * checker enforces.
 */
#include "dgf_test.h"

#define LAST_BLOCK (DGF_MAIN_BASE + DGF_MAIN_SIZE - 32)
#define C_ADDI_A0  0x0505
#define ADDI_A0    0x00150513

  .text
  .globl main
main:
  CHECK 1
  la s3, callee
  li t0, 0x8003ffc0
  bne s3, t0, dgf_fail

  /* the last block of main memory */
  CHECK 2
  li s2, LAST_BLOCK
  li t0, C_ADDI_A0
  li t1, 0
1:
  add t2, s2, t1
  sh t0, 0(t2)
  addi t1, t1, 2
  li t3, 30
  bltu t1, t3, 1b
  li t0, ADDI_A0 & 0xffff
  sh t0, 30(s2)
  fence.i

  /* fifteen increments, then the fault */
  CHECK 3
  EXPECT_TRAP 2f
  li a0, 0
  jalr ra, 0(s2)
  FAIL
2:
  EXPECT a0, 15
  EXPECT_MCAUSE CAUSE_FETCH_ACCESS
  TRAP_FIELD t5, DGF_TRAP_MEPC
  addi t6, s2, 30
  bne t5, t6, dgf_fail

  /* the call */
  CHECK 4
  li a0, 0
  jalr ra, 0(s3)
  jalr ra, 0(s3)
  EXPECT a0, 18
  PASS

  /* the routine's second block is 0x8003ffe0, which agrees with 0x8fffffe0 below bit 17 */
  .option push
  .option norvc
  .option norelax
  .section .text.callee, "ax", @progbits
  .balign 0x20000
  .skip 0x1ffc0
callee:
  .rept 9
  addi a0, a0, 1
  .endr
  ret
  .option pop
