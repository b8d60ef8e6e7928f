/*
 * Branches the predictor cannot learn: each direction is a bit of a
 * xorshift sequence. One loop takes them as branches, including a slow
 * branch on a quotient with a fast one in its shadow, and calls through a
 * table of function pointers. A second loop computes the same results from
 * the same sequence without a single data-dependent branch or divide.
 */
#include "dgf_test.h"

#define ITERATIONS 400
#define SEED       0x9e3779b97f4a7c15

/* xorshift64 step of reg, clobbers t0 */
.macro STEP reg
  slli t0, \reg, 13
  xor \reg, \reg, t0
  srli t0, \reg, 7
  xor \reg, \reg, t0
  slli t0, \reg, 17
  xor \reg, \reg, t0
.endm

/* bit number of reg into dest as 0 or 1 */
.macro BIT dest, reg, number
  srli \dest, \reg, \number
  andi \dest, \dest, 1
.endm

/*
 * Dividend and divisor whose quotient is bits 8 to 15 of s0: the divisor
 * is bits 20 to 31 with bit 0 set, the remainder bits 40 to 51 clipped
 * below the divisor. Leaves the quotient in a3, the dividend in a4 and the
 * divisor in a5.
 */
.macro OPERANDS
  srli a3, s0, 8
  andi a3, a3, 0xff
  srli a5, s0, 20
  li t1, 0xfff
  and a5, a5, t1
  ori a5, a5, 1
  srli t2, s0, 40
  and t2, t2, t1
  addi t1, a5, -1
  minu t2, t2, t1
  mul a4, a3, a5
  add a4, a4, t2
.endm

  .text
  .globl main
main:
  mv s9, ra

  /* branches */
  li s0, SEED
  li s1, 1
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, 0
  li s6, 0
  li s7, ITERATIONS
  la s8, functions
loop:
  STEP s0

  andi t1, s0, 1
  beqz t1, 1f
  addi s1, s1, 3
  j 2f
1:
  xori s1, s1, 0x55
2:
  andi t1, s0, 2
  bnez t1, 3f
  slli s1, s1, 1
3:
  andi t1, s0, 4
  beqz t1, 4f
  add s2, s2, s1
  j 5f
4:
  addi s2, s2, -1
5:
  andi t1, s0, 8
  beqz t1, 6f
  andi t1, s0, 1
  beqz t1, 6f
  addi s3, s3, 1
6:

  /* a slow branch on the quotient, a fast one on either side of it */
  OPERANDS
  div t2, a4, a5
  andi t3, t2, 1
  beqz t3, 7f
  add s4, s4, t2
  andi t4, s0, 0x10
  bnez t4, 8f
  addi s5, s5, 1
  j 9f
7:
  xor s4, s4, t2
  andi t4, s0, 0x10
  bnez t4, 8f
  addi s5, s5, 1
  j 9f
8:
  addi s5, s5, 7
9:

  /* one of eight functions picked by bits 30 to 32 */
  srli t1, s0, 30
  andi t1, t1, 7
  slli t1, t1, 3
  add t1, t1, s8
  ld t1, 0(t1)
  jalr ra, 0(t1)

  addi s7, s7, -1
  bnez s7, loop

  /* the same without branches */
  li s0, SEED
  li a0, 1
  li a1, 0
  li a2, 0
  li a6, 0
  li a7, 0
  li s10, 0
  li s7, ITERATIONS
reference:
  STEP s0

  BIT t1, s0, 0
  neg t1, t1
  addi t2, a0, 3
  xori t3, a0, 0x55
  and t2, t2, t1
  not t1, t1
  and t3, t3, t1
  or a0, t2, t3
  BIT t1, s0, 1
  xori t1, t1, 1
  sll a0, a0, t1
  BIT t1, s0, 2
  neg t1, t1
  addi t2, a1, -1
  add t3, a1, a0
  and t3, t3, t1
  not t1, t1
  and t2, t2, t1
  or a1, t2, t3
  BIT t1, s0, 3
  BIT t2, s0, 0
  and t1, t1, t2
  add a2, a2, t1

  OPERANDS
  andi t1, a3, 1
  neg t1, t1
  add t2, a6, a3
  xor t3, a6, a3
  and t2, t2, t1
  not t1, t1
  and t3, t3, t1
  or a6, t2, t3
  BIT t1, s0, 4
  slli t2, t1, 2
  sh1add t1, t1, t2
  addi t1, t1, 1
  add a7, a7, t1

  BIT t1, s0, 30
  BIT t2, s0, 31
  BIT t3, s0, 32
  sh1add t1, t2, t1
  sh2add t1, t3, t1
  mul t2, t1, t1
  addi t2, t2, 11
  sh1add t3, s10, s10
  add s10, t3, t2

  addi s7, s7, -1
  bnez s7, reference

  CHECK 1
  bne s1, a0, dgf_fail
  CHECK 2
  bne s2, a1, dgf_fail
  CHECK 3
  bne s3, a2, dgf_fail
  CHECK 4
  bne s4, a6, dgf_fail
  CHECK 5
  bne s5, a7, dgf_fail
  CHECK 6
  bne s6, s10, dgf_fail

  /* the sequence took both ways often enough to matter */
  CHECK 7
  li t0, ITERATIONS * 3 / 8
  bgeu s3, t0, dgf_fail
  li t0, ITERATIONS / 8
  bltu s3, t0, dgf_fail

  mv ra, s9
  li a0, 0
  ret

/* s6 = 3 * s6 + k * k + 11 for function k */
.macro FUNCTION k
function_\k:
  sh1add s6, s6, s6
  addi s6, s6, \k * \k + 11
  ret
.endm

  FUNCTION 0
  FUNCTION 1
  FUNCTION 2
  FUNCTION 3
  FUNCTION 4
  FUNCTION 5
  FUNCTION 6
  FUNCTION 7

  .section .rodata
  .balign 8
functions:
  .dword function_0, function_1, function_2, function_3
  .dword function_4, function_5, function_6, function_7
