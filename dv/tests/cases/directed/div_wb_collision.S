/*
 * Divides of random operand lengths, so their latencies vary, among
 * independent multiplies, FP adds and FP operations with integer results,
 * which share the divider's write port. Every result is stored and checked
 * afterwards: quotient and remainder by the division identity, FP results
 * against integer arithmetic on exactly representable values, and the rest
 * by recomputing each operation alone. A lost or misrouted write shows as a
 * wrong result.
 */
#include "dgf_test.h"

#define ITEMS        128
#define ITEM_BYTES   32
#define RESULT_BYTES 64
#define SEED         0x853c49e6748fea9b
#define HALF_RANGE   (1 << 39)

/* xorshift64 step of s0 into t0 */
.macro STEP
  slli t0, s0, 13
  xor s0, s0, t0
  srli t0, s0, 7
  xor s0, s0, t0
  slli t0, s0, 17
  xor s0, s0, t0
  mv t0, s0
.endm

/* value with a random length of 1 to 64 bits and a random sign into reg */
.macro RANDOM_LENGTH reg
  STEP
  andi t1, t0, 63
  li t2, 63
  sub t1, t2, t1
  srli t0, t0, 8
  srl \reg, t0, t1
  STEP
  andi t1, t0, 1
  beqz t1, 8f
  neg \reg, \reg
8:
.endm

/* a signed 40-bit value into reg */
.macro RANDOM_SMALL reg
  STEP
  slli \reg, t0, 24
  srai \reg, \reg, 24
.endm

/* the operations of one item from its operands at offset in the table */
.macro ITEM offset
  ld a0, (\offset + 0)(s1)
  ld a1, (\offset + 8)(s1)
  ld a2, (\offset + 16)(s1)
  ld a3, (\offset + 24)(s1)
  div t0, a0, a1
  rem t1, a0, a1
  mul t2, a2, a3
  fcvt.d.l ft0, a2
  fcvt.d.l ft1, a3
  mulh t3, a2, a3
  fadd.d ft2, ft0, ft1
  divuw t4, a0, a1
  flt.d t5, ft0, ft1
  fcvt.l.d t6, ft2
  fclass.d a4, ft2
  fsub.d ft3, ft0, ft1
  fmv.x.d a5, ft3
  sd t0, (\offset * 2 + 0)(s2)
  sd t1, (\offset * 2 + 8)(s2)
  sd t2, (\offset * 2 + 16)(s2)
  sd t3, (\offset * 2 + 24)(s2)
  sd t4, (\offset * 2 + 32)(s2)
  sd t5, (\offset * 2 + 40)(s2)
  sd t6, (\offset * 2 + 48)(s2)
  sd a4, (\offset * 2 + 56)(s2)
  fsd ft3, 0(s3)
  addi s3, s3, 8
.endm

  .text
  .globl main
main:
  mv s9, ra

  /* operands: dividend, divisor, two 40-bit values */
  li s0, SEED
  la s1, operands
  li s2, ITEMS
1:
  RANDOM_LENGTH a0
  RANDOM_LENGTH a1
  RANDOM_SMALL a2
  RANDOM_SMALL a3
  sd a0, 0(s1)
  sd a1, 8(s1)
  sd a2, 16(s1)
  sd a3, 24(s1)
  addi s1, s1, ITEM_BYTES
  addi s2, s2, -1
  bnez s2, 1b

  /* the corner cases of the first items */
  la s1, operands
  li t0, 12345
  sd t0, 0(s1)
  sd zero, 8(s1)
  li t0, 1 << 63
  sd t0, 32(s1)
  li t0, -1
  sd t0, 40(s1)
  li t0, 77
  sd t0, 64(s1)
  sd t0, 72(s1)
  sd t0, 80(s1)
  neg t0, t0
  sd t0, 88(s1)

  /* the stream, two items an iteration */
  la s1, operands
  la s2, results
  la s3, differences
  li s4, ITEMS / 2
2:
  ITEM 0
  ITEM ITEM_BYTES
  addi s1, s1, 2 * ITEM_BYTES
  addi s2, s2, 2 * RESULT_BYTES
  addi s4, s4, -1
  bnez s4, 2b

  /* checks, one item at a time */
  la s1, operands
  la s2, results
  la s3, differences
  li s4, ITEMS
check:
  ld a0, 0(s1)
  ld a1, 8(s1)
  ld a2, 16(s1)
  ld a3, 24(s1)
  ld s5, 0(s2)
  ld s6, 8(s2)

  /* division by zero, overflow, then the identity with the remainder's bounds */
  CHECK 1
  bnez a1, 3f
  li t0, -1
  bne s5, t0, dgf_fail
  bne s6, a0, dgf_fail
  j 6f
3:
  CHECK 2
  li t0, -1
  bne a1, t0, 4f
  li t0, 1 << 63
  bne a0, t0, 4f
  bne s5, a0, dgf_fail
  bnez s6, dgf_fail
  j 6f
4:
  CHECK 3
  mul t0, s5, a1
  add t0, t0, s6
  bne t0, a0, dgf_fail
  CHECK 4
  beqz s6, 6f
  xor t0, s6, a0
  bltz t0, dgf_fail
  CHECK 5
  sra t0, s6, 63
  xor t1, s6, t0
  sub t1, t1, t0
  sra t0, a1, 63
  xor t2, a1, t0
  sub t2, t2, t0
  bgeu t1, t2, dgf_fail
6:

  /* multiplies and the unsigned word divide, each alone */
  CHECK 6
  mul t0, a2, a3
  ld t1, 16(s2)
  bne t0, t1, dgf_fail
  CHECK 7
  mulh t0, a2, a3
  ld t1, 24(s2)
  bne t0, t1, dgf_fail
  CHECK 8
  divuw t0, a0, a1
  ld t1, 32(s2)
  bne t0, t1, dgf_fail

  /* FP results from integer arithmetic, all values exact */
  CHECK 9
  slt t0, a2, a3
  ld t1, 40(s2)
  bne t0, t1, dgf_fail
  CHECK 10
  add t2, a2, a3
  ld t1, 48(s2)
  bne t2, t1, dgf_fail
  CHECK 11
  li t0, 0x10
  beqz t2, 7f
  li t0, 0x40
  bgtz t2, 7f
  li t0, 0x02
7:
  ld t1, 56(s2)
  bne t0, t1, dgf_fail
  CHECK 12
  sub t2, a2, a3
  fld ft0, 0(s3)
  fcvt.l.d t0, ft0
  bne t0, t2, dgf_fail

  addi s1, s1, ITEM_BYTES
  addi s2, s2, RESULT_BYTES
  addi s3, s3, 8
  addi s4, s4, -1
  bnez s4, check

  mv ra, s9
  li a0, 0
  ret

  .bss
  .balign 64
operands:
  .zero ITEMS * ITEM_BYTES
results:
  .zero ITEMS * RESULT_BYTES
differences:
  .zero ITEMS * 8
