/*
 * Straight-line code for the decode and rename width on a mix that the
 * pipes can take at four macro-ops a cycle: a loop of 512 independent
 * macro-ops, in groups of nine ALU instructions (four of them 16-bit), two
 * loads, one store, two FP adds and two FP multiplies. Loads and the store
 * drain share the D-cache's tag port, so together they stay below one a
 * cycle. No pair fuses and no instruction is a zero idiom. Loads and
 * stores use separate buffers, and every source is a register that the
 * loop never writes. The second, warm pass reports its cycle and
 * instruction counts; every instruction is one macro-op.
 */
#include "dgf_test.h"

#define TRIPS 20

.macro GROUP offset
  addi a0, s1, 1
  c.mv a1, s2
  fadd.d ft0, fs0, fs1
  ld t0, \offset(t4)
  xor a2, s3, s4
  c.li a3, 5
  fmul.d ft1, fs2, fs3
  sd s5, \offset(t5)
  or a4, s1, s3
  c.mv a5, s4
  fadd.d ft2, fs1, fs2
  ld t3, \offset+8(t4)
  sub a6, s2, s5
  c.li a7, 7
  fmul.d ft3, fs0, fs3
  andi t2, s3, 12
.endm

  .text
  .globl main
main:
  li s1, 0x1111
  li s2, 0x2222
  li s3, 0x3333
  li s4, 0x4444
  li s5, 0x5555
  li t0, 0x3ff0000000000000
  fmv.d.x fs0, t0
  li t0, 0x4000000000000000
  fmv.d.x fs1, t0
  li t0, 0x4008000000000000
  fmv.d.x fs2, t0
  li t0, 0x4010000000000000
  fmv.d.x fs3, t0
  la t4, source
  la t5, sink
  li s10, 2

pass:
  li s0, TRIPS
  csrr s11, minstret
  csrr ra, mcycle
  j loop

  .balign 64
loop:
  .set offset, 0
  .rept 32
  GROUP offset
  .set offset, offset + 16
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
  li t0, 0x1234 + 63
  bne t3, t0, dgf_fail
  CHECK 3
  ld t0, 496(t5)
  bne t0, s5, dgf_fail
  CHECK 4
  fmv.x.d t0, ft0
  li t1, 0x4008000000000000
  bne t0, t1, dgf_fail
  CHECK 5
  fmv.x.d t0, ft1
  li t1, 0x4028000000000000
  bne t0, t1, dgf_fail

  /* mcycle delta, then minstret delta, of the warm pass */
  li t0, DGF_PERF
  sd gp, 0(t0)
  sd tp, 0(t0)
  PASS

  .data
  .balign 64
source:
  .set value, 0x1234
  .rept 64
  .dword value
  .set value, value + 1
  .endr
sink:
  .zero 512
