/*
 * Runs on the core testbench only, because it reads the micro-BTB events.
 *
 * A loop of one block runs from the micro-BTB, and a loop of two blocks,
 * the first entered at its last instruction, must run one round in two
 * cycles. Both count event 28 once a round and event 29 never. Each figure
 * is the difference between a run of LONG and one of SHORT rounds, and is
 * reported as a perf line: cycles, hits and overrides of the one block
 * loop, then of the two block loop. The one block loop's cycles are check 1
 * of ubtb_loop_rate, so the checks here are numbered from 2.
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

  RUN_DELTA one_block, SHORT, LONG
  REPORT s5
  REPORT s6
  REPORT s7
  CHECK 2
  EXPECT_EVENTS s6, ROUNDS
  CHECK 3
  EXPECT_EVENTS s7, 0

  /* the rate goes last, so that a slow loop still has its counts checked */
  RUN_DELTA two_blocks, SHORT, LONG
  REPORT s5
  REPORT s6
  REPORT s7
  CHECK 5
  EXPECT_EVENTS s6, ROUNDS
  CHECK 6
  EXPECT_EVENTS s7, 0
  CHECK 4
  EXPECT_RANGE s5, 2 * ROUNDS, 2 * ROUNDS + SLACK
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
