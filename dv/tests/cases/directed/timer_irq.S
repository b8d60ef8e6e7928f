/*
 * Runs on the core testbench only: Spike has no mtimecmp or mtime registers
 * on the device page.
 */
#include "dgf_test.h"

#define MTIP        (1 << IRQ_M_TIMER)
#define TIMER_CAUSE ((1 << 63) | IRQ_M_TIMER)

/* spin until mip has (value) in bits mask, at most 10000 times */
.macro WAIT_MIP mask, value
  li t3, 10000
3:
  csrr t4, mip
  andi t4, t4, \mask
  li t6, \value
  beq t4, t6, 4f
  addi t3, t3, -1
  bnez t3, 3b
  FAIL
4:
.endm

  .text
  .globl main
main:
  li s0, DGF_MTIMECMP
  li s1, DGF_MTIME
  li t0, -1
  sd t0, 0(s0)
  li t0, MTIP
  csrw mie, t0

  /* taken while spinning */
  CHECK 1
  ld t0, 0(s1)
  addi t0, t0, 200
  sd t0, 0(s0)
  EXPECT_TRAP 1f
  csrsi mstatus, MSTATUS_MIE
2:
  li t1, 100000
5:
  addi t1, t1, -1
  bnez t1, 5b
3:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  EXPECT t0, TIMER_CAUSE
  TRAP_FIELD t0, DGF_TRAP_MEPC
  la t1, 2b
  bltu t0, t1, dgf_fail
  la t1, 3b
  bgtu t0, t1, dgf_fail

  /* mtime has passed the compare value, and MTIP stays pending */
  CHECK 2
  ld t0, 0(s1)
  ld t1, 0(s0)
  bltu t0, t1, dgf_fail
  csrr t0, mip
  andi t0, t0, MTIP
  beqz t0, dgf_fail
  li t0, -1
  sd t0, 0(s0)
  WAIT_MIP MTIP, 0

  /* already pending: taken right after the write that enables it */
  CHECK 3
  sd zero, 0(s0)
  WAIT_MIP MTIP, MTIP
  EXPECT_TRAP 1f
  csrsi mstatus, MSTATUS_MIE
2:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  EXPECT t0, TIMER_CAUSE
  EXPECT_MEPC 2b

  /* masked by mie, then taken after the mie write */
  CHECK 4
  csrw mie, zero
  csrsi mstatus, MSTATUS_MIE
  li t1, 200
5:
  addi t1, t1, -1
  bnez t1, 5b
  EXPECT_TRAP 1f
  li t0, MTIP
  csrw mie, t0
2:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  EXPECT t0, TIMER_CAUSE
  EXPECT_MEPC 2b

  /* M-mode interrupts are enabled in S-mode whatever MIE is */
  CHECK 5
  li t0, MSTATUS_MPIE
  csrc mstatus, t0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  EXPECT t0, TIMER_CAUSE
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MSTATUS
  srli t0, t0, 11
  andi t0, t0, 3
  EXPECT t0, PRV_S

  /* and in U-mode */
  CHECK 6
  EXPECT_TRAP 1f
  ENTER_MODE PRV_U, 2f
2:
  FAIL
1:
  TRAP_FIELD t0, DGF_TRAP_MCAUSE
  EXPECT t0, TIMER_CAUSE
  EXPECT_MEPC 2b

  /* mtime counts */
  CHECK 7
  li t0, -1
  sd t0, 0(s0)
  WAIT_MIP MTIP, 0
  ld t0, 0(s1)
  li t1, 100
5:
  addi t1, t1, -1
  bnez t1, 5b
  ld t1, 0(s1)
  bleu t1, t0, dgf_fail

  csrw mie, zero
  PASS
