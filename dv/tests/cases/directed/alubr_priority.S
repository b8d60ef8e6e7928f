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
 *   alu    a plain ALU micro-op, dispatched while the ALU queues hold
 *          adds that wait for a long divide, can land on ALU-BR, where
 *          twelve younger ready branches arrive one a cycle from its own
 *          dispatch cycle on. A chain of multiplies that starts from it
 *          must end no more than four cycles a run later, against its
 *          control, than the same case with no waiting adds, in which
 *          the add goes to a twin queue. The divide outlasts the
 *          branches, so no older micro-op on ALU-BR is ready beside the
 *          add. The program cannot see which queue took the add, so the
 *          number of waiting adds is swept, up to 18. From 20 on, ALU-BR
 *          is nearly full of waiting adds, the branches and the
 *          multiplies grouped with them are dispatched only as entries
 *          free, and the chain is late whatever the select does.
 */
#include "dgf_test.h"

#define REPEATS       8
#define PASSED_OVER   4
#define LOOP_ROUNDS   64
#define BRANCHES      12
#define CHAIN         24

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
  .irp waiters, 0, 8, 10, 12, 14, 16, 18
  call alu_branches_\waiters
  call alu_control_\waiters
  .endr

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

  /* with no waiting adds the add goes to a twin queue: the offset of the branches alone */
  CHECK 3
  TIME s2, alu_branches_0
  TIME s3, alu_control_0
  LOG s2
  LOG s3
  sub s4, s2, s3
  addi s4, s4, PASSED_OVER * REPEATS

  .irp waiters, 8, 10, 12, 14, 16, 18
  CHECK \waiters
  TIME s2, alu_branches_\waiters
  TIME s3, alu_control_\waiters
  LOG s2
  LOG s3
  sub t0, s2, s3
  blt s4, t0, dgf_fail
  .endr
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

/* a1 returns the cycles from before the divide to after the chain */
.macro ALU_CASE name, waiters, younger
  .balign 64
\name:
  csrr a2, mcycle
  div t0, s7, s8
  .rept \waiters
  add t1, t0, s9
  .endr
  addi a4, s9, 1
  .rept BRANCHES
  mul a4, a4, s10
  \younger
  .endr
  .rept CHAIN - BRANCHES
  mul a4, a4, s10
  .endr
  add a5, a4, t1
  csrr a3, mcycle
  sub a1, a3, a2
  ret
.endm

  .irp waiters, 0, 8, 10, 12, 14, 16, 18
  ALU_CASE alu_branches_\waiters, \waiters, "bnez s0, never"
  ALU_CASE alu_control_\waiters, \waiters, "addi t5, s0, 1"
  .endr
