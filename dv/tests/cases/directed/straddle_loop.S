/*
 * Taken control transfers that straddle two fetch blocks. The first loop is
 * two instructions whose 32-bit bnez starts in the last halfword of a block
 * and ends in the next one. The second loop is the same pair with the
 * branch inside one block. A third loop calls a function through a jal that
 * straddles, and the function returns through a jalr that straddles. Each
 * loop runs twice; the warm pass of the first two reports their cycle and
 * instruction counts, straddling loop first.
 */
#include "dgf_test.h"

#define TRIPS 400
#define CALLS 100

  .text
  .globl main
main:
  li s10, 2

pass:
  /* branch across the block boundary */
  li s0, TRIPS
  csrr s11, minstret
  csrr s9, mcycle
  j across
  .balign 32
  .skip 26
  .option push
  .option norvc
across:
  addi s0, s0, -1
  bnez s0, across
  .option pop
  csrr t0, mcycle
  csrr t1, minstret
  sub s7, t0, s9
  sub s8, t1, s11

  /* the same loop inside one block */
  li s0, TRIPS
  csrr s11, minstret
  csrr s9, mcycle
  j inside
  .balign 32
  .skip 8
  .option push
  .option norvc
inside:
  addi s0, s0, -1
  bnez s0, inside
  .option pop
  csrr t0, mcycle
  csrr t1, minstret
  sub s5, t0, s9
  sub s6, t1, s11

  /* a call and a return that straddle */
  li s0, CALLS
  li s1, 0
  j calls
  .balign 32
  .skip 30
  .option push
  .option norvc
calls:
  jal ra, bump
  addi s0, s0, -1
  bnez s0, calls
  .option pop

  addi s10, s10, -1
  bnez s10, pass

  CHECK 1
  li t0, CALLS
  bne s1, t0, dgf_fail

  li t0, DGF_PERF
  sd s7, 0(t0)
  sd s8, 0(t0)
  sd s5, 0(t0)
  sd s6, 0(t0)
  PASS

  .balign 32
  .skip 26
  .option push
  .option norvc
bump:
  addi s1, s1, 1
  jalr zero, 0(ra)
  .option pop
