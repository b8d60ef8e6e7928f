#include "dgf_test.h"

#define TRIPS 8
#define BEQ_ZERO_16 0x00000863

/*
 * fence.i right behind the store that patches code. The store misses in the
 * D-cache and is still draining when fence.i reaches the head, so fence.i
 * must wait for the store queue to see the store before the clean walk.
 */
  .text
  .globl main
main:
  /* warm the i-cache with the old code */
  CHECK 1
  li s1, TRIPS
1:
  li a0, 0
  call body
  EXPECT a0, 16
  addi s1, s1, -1
  bnez s1, 1b

  /* a taken branch over four increments, stored just before fence.i */
  CHECK 2
  la t0, patched
  li t1, BEQ_ZERO_16
  sw t1, 0(t0)
  fence.i
  li a0, 0
  call body
  EXPECT a0, 12
  PASS

  .balign 64
  .option push
  .option norvc
body:
  .rept 8
  addi a0, a0, 1
  .endr
patched:
  .rept 8
  addi a0, a0, 1
  .endr
  ret
  .option pop
