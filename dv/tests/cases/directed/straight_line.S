/*
 * Straight-line code for the decode and rename width: a loop of 256
 * independent ALU instructions, alternating 16- and 32-bit encodings, with
 * no pair that fuses and no zero idiom. Each instruction reads registers
 * that the loop never writes. The second, warm pass reports its cycle and
 * instruction counts; every instruction is one macro-op.
 */
#include "dgf_test.h"

#define TRIPS 40

.macro GROUP
  addi a0, s1, 1
  c.mv a1, s2
  xor a2, s3, s4
  c.li a3, 5
  add a4, s5, s6
  c.mv a5, s7
  sub a6, s8, s9
  c.li a7, 7
  or t0, s1, s3
  c.mv t1, s4
  and t2, s5, s7
  c.li t3, 9
  sltu t4, s6, s8
  c.mv t5, s9
  ori t6, s2, 12
  c.li a3, 11
.endm

  .text
  .globl main
main:
  li s1, 0x1111
  li s2, 0x2222
  li s3, 0x3333
  li s4, 0x4444
  li s5, 0x5555
  li s6, 0x6666
  li s7, 0x7777
  li s8, 0x8888
  li s9, 0x9999
  li s10, 2

pass:
  li s0, TRIPS
  csrr s11, minstret
  csrr ra, mcycle
  j loop

  .balign 64
loop:
  .rept 16
  GROUP
  .endr
  addi s0, s0, -1
  bnez s0, loop

  csrr t0, mcycle
  csrr t1, minstret
  sub gp, t0, ra
  sub tp, t1, s11

  addi s10, s10, -1
  bnez s10, pass

  /* the last trip's values */
  CHECK 1
  li t0, 0x1112
  bne a0, t0, dgf_fail
  CHECK 2
  bne a1, s2, dgf_fail
  CHECK 3
  li t0, 0x3333 ^ 0x4444
  bne a2, t0, dgf_fail

  /* mcycle delta, then minstret delta, of the warm pass */
  li t0, DGF_PERF
  sd gp, 0(t0)
  sd tp, 0(t0)
  PASS
