/*
 * Redirects that arrive while the micro-BTB is launching a loop of one
 * block, so that the redirect and a hit meet in P0. Each must win and the
 * program must compute what the reference model does.
 *
 *   mispredict  the loop leaves after a trip count from a table, so its
 *               exit is mispredicted while the block still hits
 *   decode      a jump never seen before sits in the block ahead of a hot
 *               loop; fetch falls through into the loop, which hits until
 *               decode redirects to the jump's target
 *   flush       a CSR write in the loop flushes and refetches every round
 */
#include "dgf_test.h"

#define COPIES      8
#define FLUSH_TRIPS 24

  .text
  .globl main
main:
  /* loop exits mispredicted at every trip count of the table */
  CHECK 1
  la s1, trip_counts
  la s2, trip_counts_end
  li s3, 0
1:
  lbu a0, 0(s1)
  call counted
  add s3, s3, a1
  addi s1, s1, 1
  bltu s1, s2, 1b
  la t0, trip_counts_sum
  ld t0, 0(t0)
  bne s3, t0, dgf_fail

  /* decode redirects ahead of hot loops */
  CHECK 2
  li a5, 0
  .irp copy, 0, 1, 2, 3, 4, 5, 6, 7
  li a0, 40
  call loop_\copy
  .endr
  EXPECT a5, (40 * COPIES)
  CHECK 3
  li a7, 0
  .irp copy, 0, 1, 2, 3, 4, 5, 6, 7
  call cold_\copy
  .endr
  EXPECT a5, (40 * COPIES)
  EXPECT a7, COPIES

  /* a flush from commit every round */
  CHECK 4
  li a0, FLUSH_TRIPS
  call flushing
  EXPECT a1, FLUSH_TRIPS
  csrr t0, mscratch
  EXPECT t0, 1
  la t0, dgf_trap_area
  csrw mscratch, t0
  PASS

  .option push
  .option norvc

/* a0 trips; a1 returns the trips made */
  .balign 32
counted:
  li a1, 0
  j 1f
  .balign 32
1:
  addi a1, a1, 1
  addi a0, a0, -1
  bnez a0, 1b
  ret

/* the loop of each copy is entered directly first, then only through the jump ahead of it */
.macro COLD_AHEAD copy
  .balign 32
cold_\copy:
  addi a7, a7, 1
  j over_\copy
  .balign 32
loop_\copy:
  addi a5, a5, 1
  addi a0, a0, -1
  bnez a0, loop_\copy
  ret
over_\copy:
  ret
.endm

  .irp copy, 0, 1, 2, 3, 4, 5, 6, 7
  COLD_AHEAD \copy
  .endr

/* a0 trips, each writing mscratch; a1 returns the trips made */
  .balign 32
flushing:
  li a1, 0
  j 1f
  .balign 32
1:
  addi a1, a1, 1
  addi a0, a0, -1
  csrw mscratch, a0
  bnez a0, 1b
  li a0, 1
  csrw mscratch, a0
  ret
  .option pop

  .section .rodata
trip_counts:
  .byte 1, 7, 3, 12, 2, 9, 31, 5, 1, 18, 4, 4, 27, 6, 2, 11
  .byte 3, 40, 1, 8, 15, 2, 22, 9, 5, 3, 36, 1, 13, 7, 2, 19
  .byte 6, 1, 25, 4, 10, 2, 33, 8, 3, 16, 1, 29, 5, 2, 12, 7
  .byte 1, 21, 3, 9, 2, 38, 6, 14, 4, 1, 26, 3, 11, 5, 17, 2
trip_counts_end:
  .balign 8
trip_counts_sum:
  .dword 656
