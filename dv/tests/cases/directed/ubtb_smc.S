/*
 * Runs on the core testbench only, because it reads the micro-BTB events.
 *
 * Code held in the micro-BTB is rewritten and fence.i follows. The
 * micro-BTB keeps its entries across fence.i, so each step starts with a
 * stale entry, and the new code must run. Each step turns block A's exit
 * into something else:
 *
 *   1  a taken branch to block B (the start)
 *   2  a nop, so A falls through
 *   3  a taken branch to block C, a new target at the same exit
 *   4  a taken jump to B one word earlier, a new exit
 *   5  C's add rewritten behind an unchanged exit to C
 *   6  the start again
 *
 * After each step the loop must settle: a difference of LONG and SHORT
 * trips counts no override, and one hit a trip for each block that ends
 * in a taken exit.
 */
#include "dgf_test.h"
#include "ubtb_measure.h"

#define SHORT   40
#define LONG    840
#define TRIPS   (LONG - SHORT)

/* write beq x0, x0 at slot, to target, then fence.i */
.macro PATCH_BRANCH slot, target
  la a1, \slot
  la a2, \target
  sub t1, a2, a1
  srli t2, t1, 12
  andi t2, t2, 0x1
  slli t0, t2, 31
  srli t2, t1, 5
  andi t2, t2, 0x3f
  slli t2, t2, 25
  or t0, t0, t2
  srli t2, t1, 1
  andi t2, t2, 0xf
  slli t2, t2, 8
  or t0, t0, t2
  srli t2, t1, 11
  andi t2, t2, 0x1
  slli t2, t2, 7
  or t0, t0, t2
  ori t0, t0, 0x63
  sw t0, 0(a1)
  fence.i
.endm

/* store the word at label into the code at slot, then fence.i */
.macro PATCH slot, word
  la t0, \word
  lw t0, 0(t0)
  la t1, \slot
  sw t0, 0(t1)
  fence.i
.endm

/* one step: the sum of a warm run, then the settled counts */
.macro STEP number, per_trip, hits
  CHECK \number
  RUN patched, SHORT
  EXPECT a4, (SHORT * \per_trip)
  RUN_DELTA patched, SHORT, LONG
  REPORT s6
  REPORT s7
  CHECK (\number + 10)
  EXPECT_EVENTS s6, (\hits * TRIPS)
  CHECK (\number + 20)
  EXPECT_EVENTS s7, 0
.endm

  .text
  .globl main
main:
  UBTB_EVENTS
  RUN patched, SHORT

  STEP 1, 1, 2
  PATCH exit_slot, word_nop
  STEP 2, 17, 1
  PATCH_BRANCH exit_slot, block_c
  STEP 3, 257, 2
  PATCH_BRANCH exit_slot, block_b
  PATCH_BRANCH early_slot, block_b
  STEP 4, 0, 2
  PATCH early_slot, word_add_one
  PATCH_BRANCH exit_slot, block_c
  PATCH c_add, word_add_more
  STEP 5, 513, 2
  PATCH_BRANCH exit_slot, block_b
  STEP 6, 1, 2
  PASS

/* a0 trips; a4 returns the sum the taken path adds */
  .option push
  .option norvc
  .balign 32
patched:
  li a4, 0
  j 1f
  .balign 32
1:
  addi a0, a0, -1
early_slot:
  addi a4, a4, 1
exit_slot:
  beq zero, zero, block_b
  addi a4, a4, 16
  .balign 32
block_b:
  bnez a0, 1b
  ret
  .balign 32
block_c:
c_add:
  addi a4, a4, 256
  bnez a0, 1b
  ret
  .option pop

  .section .rodata
  .balign 4
  .option push
  .option norvc
word_nop:
  nop
word_add_one:
  addi a4, a4, 1
word_add_more:
  addi a4, a4, 512
  .option pop
