#include "dgf_test.h"

#define ADDI_A0_ZERO 0x00000513
#define ADDI_A0_A0   0x00050513
#define RET          0x00008067
#define STEPS        24

  .text
  .globl main
main:
  /* one instruction rewritten and called 64 times */
  CHECK 1
  la s0, code_small
  li s1, 0
1:
  slli t0, s1, 20
  li t1, ADDI_A0_ZERO
  or t0, t0, t1
  sw t0, 0(s0)
  li t1, RET
  sw t1, 4(s0)
  fence.i
  jalr s0
  bne a0, s1, dgf_fail
  addi s1, s1, 1
  li t0, 64
  bne s1, t0, 1b

  /* a body across two lines, each step changes one increment from 1 to 2 */
  CHECK 2
  la s0, code_large
  li t1, ADDI_A0_ZERO
  sw t1, 0(s0)
  li t1, ADDI_A0_A0 | (1 << 20)
  li t0, 1
1:
  slli t2, t0, 2
  add t2, t2, s0
  sw t1, 0(t2)
  addi t0, t0, 1
  li t2, STEPS + 1
  bne t0, t2, 1b
  slli t2, t0, 2
  add t2, t2, s0
  li t1, RET
  sw t1, 0(t2)
  fence.i
  jalr s0
  EXPECT a0, STEPS

  li s1, 1
2:
  CHECK 3
  slli t2, s1, 2
  add t2, t2, s0
  li t1, ADDI_A0_A0 | (2 << 20)
  sw t1, 0(t2)
  fence.i
  jalr s0
  addi t0, s1, STEPS
  bne a0, t0, dgf_fail
  addi s1, s1, 1
  li t0, STEPS + 1
  bne s1, t0, 2b

  /* compressed code written as halfwords */
  CHECK 4
  la s0, code_small
  li s1, 0
3:
  andi t0, s1, 31
  slli t0, t0, 2
  li t1, 0x4501
  or t0, t0, t1
  sh t0, 0(s0)
  li t1, 0x8082
  sh t1, 2(s0)
  fence.i
  jalr s0
  andi t0, s1, 31
  bne a0, t0, dgf_fail
  addi s1, s1, 1
  li t0, 40
  bne s1, t0, 3b
  PASS

  .data
  .align 6
  .word 0
code_small:
  .zero 60
  .align 6
  .zero 32
code_large:
  .zero 4 * (STEPS + 4)
