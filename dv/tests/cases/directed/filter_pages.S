/*
 * Code on three pages, 128 KiB apart, whose blocks share their low block
 * address bits. Routines a and b run straight through their first two
 * blocks, which the filter takes, and are called in turn until it gates
 * them. Routine c then holds a return in its second block and is called
 * twice, after which a and b are called again. No block with a branch may
 * be predicted with the predictor arrays gated, which the bound fetch
 * checker enforces, and the sums must be right. It runs on the core
 * testbench only, because it counts gated blocks.
 */
#include "dgf_test.h"

#define TRIPS 24
#define EVENT_FILTER_GATED 14

  .text
  .globl main
main:
  li t0, EVENT_FILTER_GATED
  csrw mhpmevent3, t0
  csrw mhpmcounter3, zero
  csrw mcountinhibit, zero

  /* a and b until the filter gates their blocks */
  CHECK 1
  la s2, page_a
  la s3, page_b
  la s4, page_c
  li s1, TRIPS
1:
  li a0, 0
  jalr ra, 0(s2)
  jalr ra, 0(s3)
  EXPECT a0, 32
  addi s1, s1, -1
  bnez s1, 1b
  csrr t0, mhpmcounter3
  beqz t0, dgf_fail

  /* c twice, with its return where a and b are branch-free */
  CHECK 2
  li a0, 0
  jalr ra, 0(s4)
  jalr ra, 0(s4)
  EXPECT a0, 18

  /* all three in turn */
  CHECK 3
  li s1, TRIPS
1:
  li a0, 0
  jalr ra, 0(s2)
  jalr ra, 0(s4)
  jalr ra, 0(s3)
  jalr ra, 0(s4)
  EXPECT a0, 50
  addi s1, s1, -1
  bnez s1, 1b

  /* the pages lie where the case needs them */
  CHECK 4
  la t0, page_b
  sub t0, t0, s2
  EXPECT t0, 0x20000
  la t0, page_c
  sub t0, t0, s3
  EXPECT t0, 0x20000
  PASS

  .option push
  .option norvc
  .option norelax
  .section .text.page_a, "ax", @progbits
  .balign 0x20000
page_a:
  .rept 16
  addi a0, a0, 1
  .endr
  ret

  .section .text.page_b, "ax", @progbits
  .balign 0x20000
page_b:
  .rept 16
  addi a0, a0, 1
  .endr
  ret

  .section .text.page_c, "ax", @progbits
  .balign 0x20000
page_c:
  .rept 9
  addi a0, a0, 1
  .endr
  ret
  .option pop
