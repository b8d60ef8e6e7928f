/*
 * Runs on the core testbench only, because it reads the micro-BTB events.
 *
 * A branch is taken many times, then never. After two direction overrides
 * by P2 its counter is below the threshold and the entry stops
 * redirecting, so the loop must run as fast as a copy whose branch was
 * never taken. The overrides of the run that follows the change, less
 * those of the next run, are logged but not checked, because two is less
 * than the edges of a window can move. Steady figures are differences
 * between runs of LONG and SHORT trips. ubtb_disagree has the other
 * three ways in which P2 disagrees with the micro-BTB, in checks 1 to 14,
 * so the checks here are numbered from 15.
 */
#include "dgf_test.h"
#include "ubtb_measure.h"

#define SHORT        40
#define LONG         840
#define TRIPS        (LONG - SHORT)
#define SLACK        16

  .text
  .globl main
main:
  UBTB_EVENTS

  /* false: taken until the counter saturates, then never */
  CHECK 15
  li a1, 1
  RUN one_exit, LONG
  li a1, 0
  RUN one_exit, SHORT
  mv s8, s4
  RUN one_exit, 1
  RUN one_exit, SHORT
  sub s8, s8, s4
  RUN one_exit, 1
  REPORT s8
  CHECK 16
  RUN_DELTA one_exit, SHORT, LONG
  REPORT s5
  REPORT s6
  REPORT s7
  EXPECT_EVENTS s6, (TRIPS)

  /* the overrides go last, so that the comparison with the fresh copy still runs */
  CHECK 18
  mv s8, s5
  mv s9, s7
  li a1, 0
  RUN one_exit_fresh, SHORT
  RUN_DELTA one_exit_fresh, SHORT, LONG
  REPORT s5
  add t0, s5, SLACK
  blt t0, s8, dgf_fail
  CHECK 17
  EXPECT_EVENTS s9, 0
  PASS

  .option push
  .option norvc

/* a0 trips of a branch that ends its block, taken while a1 is set */
.macro ONE_EXIT name
  .balign 32
\name:
  li a4, 0
  j 1f
  .balign 32
  .skip 24
1:
  addi a0, a0, -1
  bnez a1, 2f
  addi a4, a4, 1
2:
  bnez a0, 1b
  ret
.endm

  ONE_EXIT one_exit
  ONE_EXIT one_exit_fresh
  .option pop
