/*
 * Runs on the core testbench only, because it reads the micro-BTB events.
 *
 * A loop of one block must run one round a cycle from the micro-BTB. The
 * figure is the difference between a run of LONG and one of SHORT rounds,
 * and is reported as a perf line, followed by the hits and overrides of
 * the same runs, which ubtb_loop_counts checks.
 */
#include "dgf_test.h"
#include "ubtb_measure.h"

#define SHORT      200
#define LONG       1200
#define ROUNDS     (LONG - SHORT)
#define SLACK      16

  .text
  .globl main
main:
  UBTB_EVENTS

  /* warm both loops */
  RUN one_block, SHORT
  RUN two_blocks, SHORT

  CHECK 1
  RUN_DELTA one_block, SHORT, LONG
  REPORT s5
  REPORT s6
  REPORT s7
  EXPECT_RANGE s5, ROUNDS, ROUNDS + SLACK
  PASS

  .option push
  .option norvc
  .balign 32
one_block:
  addi a0, a0, -1
  bnez a0, one_block
  ret

  /* the loop enters its first block at the last word */
  .balign 32
two_blocks:
  j 1f
  .balign 32
  .skip 28
1:
  addi a0, a0, -1
  bnez a0, 1b
  ret
  .option pop
