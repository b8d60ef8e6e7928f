/*
 * fence.i after rewritten code, with the filter matching whole block
 * addresses. The routine at patch runs straight through two blocks and
 * is called until the filter gates them. A return is then written into
 * its second block and fence.i follows. Straight code 128 KiB above it
 * then fills the filter again, with blocks whose low address bits equal
 * those of the rewritten blocks, and the rewritten routine is called
 * twice. Its return must not be predicted with the predictor arrays
 * gated, which the bound fetch checker enforces. It runs on the core
 * testbench only, because it counts gated blocks.
 */
#include "dgf_test.h"

#define TRIPS 24
#define RET 0x00008067
#define EVENT_FILTER_GATED 14

  .text
  .globl main
main:
  li t0, EVENT_FILTER_GATED
  csrw mhpmevent3, t0
  csrw mhpmcounter3, zero
  csrw mcountinhibit, zero

  /* sixteen increments, both blocks gated in the end */
  CHECK 1
  la s2, patch
  la s3, straight
  li s1, TRIPS
1:
  li a0, 0
  jalr ra, 0(s2)
  EXPECT a0, 16
  addi s1, s1, -1
  bnez s1, 1b
  csrr t0, mhpmcounter3
  beqz t0, dgf_fail

  /* a return after nine increments */
  CHECK 2
  li t0, RET
  sw t0, 36(s2)
  fence.i

  /* the straight code, then the rewritten routine twice */
  CHECK 3
  li a0, 0
  jalr ra, 0(s3)
  EXPECT a0, 16
  li a0, 0
  jalr ra, 0(s2)
  jalr ra, 0(s2)
  EXPECT a0, 18

  CHECK 4
  sub t0, s3, s2
  EXPECT t0, 0x20000
  PASS

  .option push
  .option norvc
  .option norelax
  .section .text.patch, "ax", @progbits
  .balign 0x20000
patch:
  .rept 16
  addi a0, a0, 1
  .endr
  ret

  .section .text.straight, "ax", @progbits
  .balign 0x20000
straight:
  .rept 16
  addi a0, a0, 1
  .endr
  ret
  .option pop
