/*
 * Runs on the core testbench only, because it reads the slot events.
 *
 * Straight-line ALU code at the bound of the three ALU pipes (ALU0, ALU1
 * and ALU-BR, one micro-op a cycle each). The ALU queues stay full, so
 * dispatch splits groups in a repeating pattern and rename stalls in every
 * few cycles, and decode must still hand over a group in every cycle that
 * rename takes one. The loop body holds BODY independent 32-bit
 * instructions, two register sources each, none fused and none a zero
 * idiom, in groups of four that end with the loop's branch.
 *
 * The figures are the difference between a run of LONG and one of SHORT
 * trips, as in handover_stall.
 */
#include "dgf_test.h"
#include "handover_measure.h"

#define BODY        256
#define SHORT       20
#define LONG        40
#define TRIPS       (LONG - SHORT)
#define MACRO_OPS   (BODY * TRIPS)
/* four groups, by which the edges of two windows can differ */
#define EDGE_SLACK  16
#define EDGE_CYCLES 4

/* the cycles that three pipes need for a trip, rounded up */
#define TRIP_CYCLES ((BODY + 2) / 3)

#define EVENT_ALU0_BLOCKED  34
#define EVENT_ALUBR_BLOCKED 36

.macro GROUP
  add a0, s1, s2
  xor a1, s3, s4
  or a2, s5, s6
  sub a3, s7, s8
  and a4, s9, s1
  add a5, s2, s4
  xor a6, s6, s8
  or t3, s3, s5
.endm

  .text
  .globl main
main:
  li s1, 0x1111
  li s2, 0x2222
  li s3, 0x3333
  li s4, 0x4444
  li s5, 0x5555
  li s6, 0x6666
  li s7, 0x7777
  li s8, 0x8888
  li s9, 0x9999

  SELECT_EVENTS EVENT_SLOT_FILLED, EVENT_SLOT_REDIRECT, EVENT_SLOT_EMPTY, EVENT_SLOT_RECORD, \
    EVENT_ALU0_BLOCKED, EVENT_ALUBR_BLOCKED

  /* warm the caches, the predictor and both records, so that the two
     measured runs start and end alike */
  MEASURE alu_loop, SHORT, long_run
  MEASURE alu_loop, SHORT, short_run
  MEASURE alu_loop, SHORT, short_run
  MEASURE alu_loop, LONG, long_run

  DELTA s1, long_run, short_run, RESULT_CYCLES
  DELTA s2, long_run, short_run, RESULT_EVENT3
  DELTA s3, long_run, short_run, RESULT_EVENT4
  DELTA s4, long_run, short_run, RESULT_EVENT5
  DELTA s5, long_run, short_run, RESULT_EVENT6
  DELTA s6, long_run, short_run, RESULT_EVENT7
  DELTA s7, long_run, short_run, RESULT_EVENT8
  REPORT s1
  REPORT s2
  REPORT s3
  REPORT s4
  REPORT s5
  REPORT s6
  REPORT s7

  /* every macro-op of the extra trips fills a slot, within the edges */
  CHECK 1
  EXPECT_WITHIN s2, MACRO_OPS - EDGE_SLACK, MACRO_OPS + EDGE_SLACK

  /* Decode leaves no slot empty, with one group a trip allowed for the
     taken exit, and the edges. A decode that loses one hand-over cycle
     after each split group, one in about every four cycles, leaves some
     80 slots empty a trip and 1,600 in all. */
  CHECK 2
  add t0, s4, s5
  EXPECT_WITHIN t0, -EDGE_SLACK, 4 * TRIPS + EDGE_SLACK

  /* the extra trips take no redirect beyond the edges */
  CHECK 3
  EXPECT_WITHIN s3, -EDGE_SLACK, EDGE_SLACK

  /* At least the cycles of three pipes, and at most one more a trip. The
     lost cycle after each split group above would take about 107 cycles a
     trip against the limit of 87. */
  CHECK 4
  EXPECT_WITHIN s1, TRIPS * BODY / 3 - EDGE_CYCLES, TRIPS * (TRIP_CYCLES + 1) + EDGE_CYCLES

  CHECK 5
  li t0, 0x1111 + 0x2222
  bne a0, t0, dgf_fail
  li t0, 0x3333 | 0x5555
  bne t3, t0, dgf_fail
  PASS

  .option push
  .option norvc
  .balign 64
alu_loop:
  .rept BODY / 8 - 1
  GROUP
  .endr
  add a0, s1, s2
  xor a1, s3, s4
  or a2, s5, s6
  sub a3, s7, s8
  and a4, s9, s1
  addi a7, a7, -1
  or t3, s3, s5
  bnez a7, alu_loop
  ret
  .option pop

  .data
  .balign 64
short_run:
  .zero RESULT_SIZE
  .balign 64
long_run:
  .zero RESULT_SIZE
