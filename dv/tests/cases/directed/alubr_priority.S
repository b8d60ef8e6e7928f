/*
 * Runs on the core testbench only, because it times micro-ops with mcycle.
 *
 * ALU-BR selects branches first, but never passes over the micro-op at the
 * ROB head, and passes over any other micro-op at most four times. Each
 * case is timed against a control run in which the younger ready branches
 * are replaced by instructions that are not branches, and the figures are
 * logged as perf lines (case, then control).
 *
 *   head   a csrr becomes the ROB head while a straight run of younger
 *          ready branches, or a tight loop, offers ALU-BR a branch every
 *          cycle; the csrr must issue as in the control
 *   alu    a plain ALU micro-op, dispatched while the twin ALU queues hold
 *          micro-ops that wait for a divide, lands on ALU-BR among ready
 *          branches; a chain of multiplies that starts from it must end
 *          no more than four cycles after the control's
 */
#include "dgf_test.h"

#define REPEATS       8
#define PASSED_OVER   4
#define LOOP_ROUNDS   64
#define WAITERS       24
#define CHAIN         32

/* sum over REPEATS runs of routine, which returns cycles in a1, into reg */
.macro TIME reg, routine
  li \reg, 0
  li s1, REPEATS
1:
  call \routine
  add \reg, \reg, a1
  addi s1, s1, -1
  bnez s1, 1b
.endm

.macro LOG reg
  li t6, DGF_PERF
  sd \reg, 0(t6)
.endm

  .text
  .globl main
main:
  li s0, 0
  li s7, -1
  srli s7, s7, 1
  li s8, 3
  li s9, 5
  li s10, 1

  /* warm every routine */
  call head_branches
  call head_control
  call head_loop
  call alu_branches
  call alu_control

  CHECK 1
  TIME s2, head_branches
  TIME s3, head_control
  LOG s2
  LOG s3
  bltu s3, s2, dgf_fail

  CHECK 2
  TIME s2, head_loop
  LOG s2
  LOG s3
  bltu s3, s2, dgf_fail

  CHECK 3
  TIME s2, alu_branches
  TIME s3, alu_control
  LOG s2
  LOG s3
  addi t0, s3, PASSED_OVER * REPEATS
  bltu t0, s2, dgf_fail
  PASS

never:
  j dgf_fail

/* the second mcycle read is at the head while younger branches are ready */
  .balign 64
head_branches:
  csrr a2, mcycle
  csrr a3, mcycle
  .rept 48
  bnez s0, never
  .endr
  sub a1, a3, a2
  ret

  .balign 64
head_control:
  csrr a2, mcycle
  csrr a3, mcycle
  .rept 48
  addi t0, s0, 1
  .endr
  sub a1, a3, a2
  ret

  .balign 64
head_loop:
  li a0, LOOP_ROUNDS
  csrr a2, mcycle
  csrr a3, mcycle
1:
  addi a0, a0, -1
  bnez a0, 1b
  sub a1, a3, a2
  ret

/*
 * WAITERS adds wait for a long divide in the ALU queues; the add after
 * them starts a chain of multiplies, which runs beside ready branches
 */
.macro ALU_CASE name, younger
  .balign 64
\name:
  csrr a2, mcycle
  div t0, s7, s8
  .rept WAITERS / 4
  add t1, t0, s9
  add t2, t0, s9
  add t3, t0, s9
  add t4, t0, s9
  .endr
  addi a4, s9, 1
  .rept CHAIN
  mul a4, a4, s10
  \younger
  .endr
  add a5, a4, t1
  csrr a3, mcycle
  sub a1, a3, a2
  ret
.endm

  ALU_CASE alu_branches, "bnez s0, never"
  ALU_CASE alu_control, "addi t5, s0, 1"
