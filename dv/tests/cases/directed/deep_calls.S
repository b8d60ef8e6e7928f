/*
 * Recursion well past the 16 entries of the return stack, with a second
 * recursion started on the way back up, so the stack overflows, unwinds and
 * refills. Each level folds its own number into the result after its call
 * returns, so a return to the wrong place or a skipped level changes the
 * result, which is checked against the same recurrences run as loops.
 *
 *   chain(k) = 7 if k = 0, else chain(k - 1) * 5 + k
 *   deep(n)  = 1 if n = 0, else x = deep(n - 1) * 3 + n, and x ^ chain(n)
 *              when n is a multiple of four
 */
#include "dgf_test.h"

.macro PUSH reg
  addi sp, sp, -16
  sd \reg, 0(sp)
.endm

.macro POP reg
  ld \reg, 0(sp)
  addi sp, sp, 16
.endm

/* deep(n) by recursion and by loops must agree */
.macro TRY number, depth
  CHECK \number
  li a0, \depth
  mv s2, sp
  call deep
  bne sp, s2, dgf_fail
  mv s3, a0
  li a0, \depth
  call deep_loop
  bne s3, a0, dgf_fail
.endm

  .text
  .globl main
main:
  PUSH ra
  TRY 1, 0
  TRY 2, 15
  TRY 3, 16
  TRY 4, 17
  TRY 5, 18
  TRY 6, 33
  TRY 7, 40
  TRY 8, 64
  TRY 9, 17

  /* alternating callers through two entry points, 48 deep */
  CHECK 10
  li a0, 48
  li a1, 0
  call ping
  EXPECT a1, 48 * 49 / 2
  EXPECT a0, 0

  /* an odd-even pair of tail-free calls that return through c.jr */
  CHECK 11
  li a0, 37
  call odd
  EXPECT a0, 1
  li a0, 36
  call odd
  EXPECT a0, 0

  POP ra
  li a0, 0
  ret

deep:
  bnez a0, 1f
  li a0, 1
  ret
1:
  PUSH ra
  PUSH s0
  mv s0, a0
  addi a0, a0, -1
  call deep
  li t0, 3
  mul a0, a0, t0
  add a0, a0, s0
  andi t0, s0, 3
  bnez t0, 2f
  PUSH a0
  mv a0, s0
  call chain
  mv t0, a0
  POP a0
  xor a0, a0, t0
2:
  POP s0
  POP ra
  ret

chain:
  bnez a0, 1f
  li a0, 7
  ret
1:
  PUSH ra
  PUSH s0
  mv s0, a0
  addi a0, a0, -1
  jal ra, chain
  li t0, 5
  mul a0, a0, t0
  add a0, a0, s0
  POP s0
  POP ra
  ret

/* a0 = deep(a0) with loops only */
deep_loop:
  mv t3, a0
  li a0, 1
  li t1, 1
1:
  bgtu t1, t3, 4f
  li t0, 3
  mul a0, a0, t0
  add a0, a0, t1
  andi t0, t1, 3
  bnez t0, 3f
  li t2, 7
  li t4, 1
2:
  bgtu t4, t1, 5f
  li t0, 5
  mul t2, t2, t0
  add t2, t2, t4
  addi t4, t4, 1
  j 2b
5:
  xor a0, a0, t2
3:
  addi t1, t1, 1
  j 1b
4:
  ret

/* a1 gathers 1 + 2 + ... + n on the way back, n counted down in a0 */
ping:
  beqz a0, 1f
  PUSH ra
  PUSH a0
  addi a0, a0, -1
  la t0, pong
  jalr ra, 0(t0)
  POP t1
  add a1, a1, t1
  POP ra
1:
  li a0, 0
  ret

pong:
  beqz a0, 1f
  PUSH ra
  PUSH a0
  addi a0, a0, -1
  call ping
  POP t1
  add a1, a1, t1
  POP ra
1:
  li a0, 0
  ret

/* parity of a0, one level per count */
odd:
  beqz a0, 1f
  PUSH ra
  addi a0, a0, -1
  call even
  POP ra
  c.jr ra
1:
  li a0, 0
  c.jr ra

even:
  beqz a0, 1f
  PUSH ra
  addi a0, a0, -1
  call odd
  POP ra
  c.jr ra
1:
  li a0, 1
  c.jr ra
