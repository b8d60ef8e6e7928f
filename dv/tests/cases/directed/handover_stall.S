/*
 * Runs on the core testbench only, because it reads the slot events.
 *
 * Decode must hand rename a group in every cycle in which rename can take
 * one, so a stall of dispatch costs no slot beyond its own cycles. The loop
 * body holds CHUNKS chunks of two groups: a divide, two ALU instructions
 * and an FP add, then three ALU instructions and an FP multiply. Each
 * divide has a dividend shorter than its divisor, so it holds the divider
 * for at least 9 cycles, against the two cycles that dispatch needs for its
 * chunk. The MUL-DIV queue therefore fills, the first group of every chunk
 * waits at dispatch for an entry, and the groups behind it must follow in
 * the cycles after the entry frees.
 *
 * The figures are the difference between a run of LONG and one of SHORT
 * trips, which cancels the edges of the two windows. Both runs follow a run
 * of SHORT trips, and every trip count is above the 16 taken exits that
 * the path history holds, so the predictor sees the same exits in both.
 */
#include "dgf_test.h"
#include "handover_measure.h"

#define CHUNKS      32
#define BODY        (8 * CHUNKS)
#define SHORT       20
#define LONG        24
#define TRIPS       (LONG - SHORT)
#define DIVIDES     (CHUNKS * TRIPS)
#define MACRO_OPS   (BODY * TRIPS)
/* four groups, by which the edges of two windows can differ */
#define EDGE_SLACK  16

#define EVENT_MULDIV_BLOCKED 37
#define EVENT_NO_REGISTERS   44

.macro CHUNK
  divu a0, s1, s2
  add a1, s3, s4
  xor a2, s5, s6
  fadd.d ft0, fs0, fs1
  or a3, s7, s8
  sub a4, s9, s1
  and a5, s2, s3
  fmul.d ft1, fs2, fs3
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
  li t0, 0x3ff0000000000000
  fmv.d.x fs0, t0
  li t0, 0x4000000000000000
  fmv.d.x fs1, t0
  li t0, 0x4008000000000000
  fmv.d.x fs2, t0
  li t0, 0x4010000000000000
  fmv.d.x fs3, t0

  SELECT_EVENTS EVENT_SLOT_FILLED, EVENT_SLOT_REDIRECT, EVENT_SLOT_EMPTY, EVENT_SLOT_RECORD, \
    EVENT_MULDIV_BLOCKED, EVENT_NO_REGISTERS

  /* warm the caches, the predictor and both records, so that the two
     measured runs start and end alike */
  MEASURE stall_loop, SHORT, long_run
  MEASURE stall_loop, SHORT, short_run
  MEASURE stall_loop, SHORT, short_run
  MEASURE stall_loop, LONG, long_run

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

  /* Every group holds four macro-ops and ends at a group boundary, so decode
     leaves no slot empty. One group a trip is allowed for the taken exit,
     and the edges. A decode that loses one hand-over cycle after each stall
     leaves four slots empty for every divide, 4 * DIVIDES = 512. */
  CHECK 2
  add t0, s4, s5
  EXPECT_WITHIN t0, -EDGE_SLACK, 4 * TRIPS + EDGE_SLACK

  /* the extra trips take no redirect beyond the edges */
  CHECK 3
  EXPECT_WITHIN s3, -EDGE_SLACK, EDGE_SLACK

  /* the divider, 9 cycles a divide at least, and not dispatch sets the pace */
  CHECK 4
  EXPECT_WITHIN s1, 9 * DIVIDES, 0x7fffffff

  CHECK 5
  EXPECT a0, 0
  li t0, 0x3333 + 0x4444
  bne a1, t0, dgf_fail
  PASS

  .option push
  .option norvc
  .balign 64
stall_loop:
  .rept CHUNKS - 1
  CHUNK
  .endr
  divu a0, s1, s2
  add a1, s3, s4
  xor a2, s5, s6
  fadd.d ft0, fs0, fs1
  or a3, s7, s8
  addi a7, a7, -1
  and a5, s2, s3
  bnez a7, stall_loop
  ret
  .option pop

  .data
  .balign 64
short_run:
  .zero RESULT_SIZE
  .balign 64
long_run:
  .zero RESULT_SIZE
