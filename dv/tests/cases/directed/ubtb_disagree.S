/*
 * Runs on the core testbench only, because it reads the micro-BTB events.
 *
 * P2 disagrees with the micro-BTB in three ways, and in each the program
 * must compute what the reference model does. The fourth way, a taken exit
 * that is taken no more, is ubtb_false_taken. Once P2 has settled, the
 * micro-BTB must follow it: no override in steady state, except where the
 * table is too small. Steady figures are differences between runs of
 * LONG and SHORT trips.
 *
 *   exit      a block whose taken exit moves to an earlier branch, and back
 *   target    two copies of a loop 2 MiB apart, which share a micro-BTB tag
 *   missed    40 blocks in a ring, more than the 32 entries hold, so every
 *             block is an override and costs the bubble of a taken exit
 *             (two cycles a block, within 5 percent), against 24 blocks
 *             that all hit (one cycle a block, within 5 percent)
 */
#include "dgf_test.h"
#include "ubtb_measure.h"

#define SHORT        40
#define LONG         840
#define TRIPS        (LONG - SHORT)
#define RING_MISSED  40
#define RING_HITS    24
#define RING_SHORT   4
#define RING_LONG    24
#define RING_ROUNDS  (RING_LONG - RING_SHORT)
#define ALIAS        0x200000
#define COPY_WORDS   16

  .text
  .globl main
main:
  UBTB_EVENTS

  /* exit: the second branch, then the first, then the second again */
  CHECK 1
  li a1, 0
  RUN two_exits, SHORT
  li a1, 1
  RUN two_exits, SHORT
  RUN_DELTA two_exits, SHORT, LONG
  REPORT s6
  REPORT s7
  EXPECT_EVENTS s6, (2 * TRIPS)
  CHECK 2
  EXPECT_EVENTS s7, 0
  CHECK 3
  li a1, 0
  RUN two_exits, SHORT
  RUN_DELTA two_exits, SHORT, LONG
  REPORT s6
  REPORT s7
  EXPECT_EVENTS s6, (TRIPS)
  CHECK 4
  EXPECT_EVENTS s7, 0

  /* target: the loop and its copy 2 MiB on, taken in turn */
  CHECK 5
  la a0, copy_source
  li a1, ALIAS
  add a1, a0, a1
  li a2, COPY_WORDS
1:
  lw t0, 0(a0)
  sw t0, 0(a1)
  addi a0, a0, 4
  addi a1, a1, 4
  addi a2, a2, -1
  bnez a2, 1b
  fence.i
  la s9, copy_source
  li t0, ALIAS
  add s10, s9, t0
  li a6, 0
  .rept 4
  mv s1, s9
  RUN aliased, SHORT
  mv s1, s10
  RUN aliased, SHORT
  .endr
  CHECK 6
  mv s1, s9
  RUN aliased, SHORT
  mv s1, s10
  RUN aliased, SHORT
  REPORT s4
  mv s5, s2
  mv s6, s3
  mv s7, s4
  mv s1, s9
  RUN aliased, SHORT
  mv s1, s10
  RUN aliased, LONG
  sub s5, s2, s5
  sub s6, s3, s6
  sub s7, s4, s7
  REPORT s6
  REPORT s7
  EXPECT_EVENTS s6, (TRIPS)
  CHECK 7
  EXPECT_EVENTS s7, 0
  CHECK 8
  EXPECT a5, (11 * SHORT + LONG)

  /* missed: a ring larger than the table, then one that fits */
  CHECK 9
  la s1, ring_missed
  RUN ring, RING_SHORT
  RUN_DELTA ring, RING_SHORT, RING_LONG
  REPORT s5
  REPORT s6
  REPORT s7
  EXPECT_EVENTS s7, (RING_MISSED * RING_ROUNDS)
  CHECK 10
  EXPECT_EVENTS s6, 0
  CHECK 11
  EXPECT_RANGE s5, 0, (2 * RING_MISSED * RING_ROUNDS) * 21 / 20
  CHECK 12
  la s1, ring_hits
  RUN ring, RING_SHORT
  RUN_DELTA ring, RING_SHORT, RING_LONG
  REPORT s5
  REPORT s6
  REPORT s7
  EXPECT_EVENTS s6, (RING_HITS * RING_ROUNDS)
  CHECK 13
  EXPECT_EVENTS s7, 0
  CHECK 14
  EXPECT_RANGE s5, 0, (RING_HITS * RING_ROUNDS) * 21 / 20

  PASS

  .option push
  .option norvc

/*
 * a0 trips. With a1 clear the block leaves by its last branch, else by
 * the first; a second block closes the loop on that path.
 */
  .balign 32
two_exits:
  li a4, 0
  li a5, 0
1:
  addi a0, a0, -1
  bnez a1, 2f
  addi a4, a4, 1
  bnez a0, 1b
  ret
  .balign 32
2:
  addi a5, a5, 1
  bnez a0, 1b
  ret

/* a0 trips of the loop at s1, which is copy_source or its copy */
aliased:
  jr s1

  .balign 4096
copy_source:
  j 1f
  .balign 32
1:
  addi a0, a0, -1
  addi a6, a6, 1
  bnez a0, 1b
  mv a5, a6
  ret
  .balign 64

/* a0 rounds of the ring of blocks at s1 */
ring:
  jr s1

.macro RING_OF name, blocks
  .balign 32
\name:
  .rept \blocks - 1
  j 1f
  .balign 32
1:
  .endr
  addi a0, a0, -1
  bnez a0, \name
  ret
.endm

  RING_OF ring_missed, RING_MISSED
  RING_OF ring_hits, RING_HITS

  .option pop
