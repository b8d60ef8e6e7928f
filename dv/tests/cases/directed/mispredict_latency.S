/*
 * One conditional branch whose direction is bit 0 of a xorshift sequence,
 * in a short loop, for reading the mispredict-to-fetch latency off the
 * commit trace. The branch opens a fetch block and tests a bit taken off a
 * word at the end of the previous iteration, so in the best case it issues
 * as soon as it is dispatched. A new word is drawn every 64 iterations. The
 * loop runs twice and the second, warm pass reports its cycle and
 * instruction counts. The taken count is checked against the same bits
 * summed without a branch.
 */
#include "dgf_test.h"

#define ITERATIONS 1000
#define SEED       0x2545f4914f6cdd1d

  .text
  .globl main
main:
  li s4, 2
  li s5, 0
  li s6, 0

pass:
  li s0, SEED
  li s1, 0
  li s2, 0
  li s3, ITERATIONS
  mv s9, s0
  andi t1, s9, 1
  li s10, 64
  csrr s7, minstret
  csrr s8, mcycle
  fence
  j loop

  .balign 64
  .option push
  .option norvc
loop:
  beqz t1, 1f
  addi s1, s1, 1
1:
  add s2, s2, t1
  srli s9, s9, 1
  addi s10, s10, -1
  bnez s10, 2f
  slli t0, s0, 13
  xor s0, s0, t0
  srli t0, s0, 7
  xor s0, s0, t0
  slli t0, s0, 17
  xor s0, s0, t0
  mv s9, s0
  li s10, 64
2:
  andi t1, s9, 1
  addi s3, s3, -1
  bnez s3, loop
  .option pop

  csrr t0, mcycle
  csrr t1, minstret
  sub s5, t0, s8
  sub s6, t1, s7

  CHECK 1
  bne s1, s2, dgf_fail
  CHECK 2
  li t0, ITERATIONS / 4
  bltu s1, t0, dgf_fail
  li t0, ITERATIONS * 3 / 4
  bgeu s1, t0, dgf_fail

  addi s4, s4, -1
  bnez s4, pass

  /* mcycle delta, then minstret delta, of the warm pass */
  li t0, DGF_PERF
  sd s5, 0(t0)
  sd s6, 0(t0)
  PASS
