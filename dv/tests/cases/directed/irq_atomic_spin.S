// tb-args: +max_cycles=400000
/*
 * Runs on the core testbench only: it needs the timer registers of the
 * device page.
 *
 * Each loop spins on a flag or lock that only the interrupt handler changes,
 * so the loop ends only if the interrupt is taken while an AMO, LR or SC is
 * at the head most of the time.
 */
#include "dgf_test.h"

#define MTIP  (1 << IRQ_M_TIMER)
#define SSIP  (1 << IRQ_S_SOFT)

/* The trap must come within this many cycles after the compare time. The
   synchronizer, one atomic at the head that misses to memory and the
   handler's own uncached read of mtime need a few hundred cycles at most, so
   only a core that keeps deferring the interrupt behind the spin exceeds it. */
#define BOUND 2000

/* spin loops, each between labels 5 and 6 */
.macro SPIN_AMOOR
5:
  amoor.w t0, zero, (s2)
  beqz t0, 5b
6:
.endm

.macro SPIN_LR
5:
  lr.w t0, (s2)
  beqz t0, 5b
6:
.endm

.macro SPIN_LRSC
5:
  lr.w t0, (s2)
  sc.w t1, t0, (s2)
  bnez t1, 5b
  beqz t0, 5b
6:
.endm

.macro SPIN_LOCK
  li t1, 1
5:
  amoswap.w.aq t0, t1, (s3)
  bnez t0, 5b
6:
.endm

/* fail with number unless low <= value < high */
.macro EXPECT_RANGE number, value, low, high
  CHECK \number
  bltu \value, \low, dgf_fail
  bgeu \value, \high, dgf_fail
.endm

/*
 * One round: arm the timer lead cycles ahead, spin in mode, then check the
 * handler counts, the trap pcs and the delay after the compare time. In
 * S-mode the timer handler raises SSIP and the S-mode handler releases the
 * spin, so both traps are checked.
 */
.macro ROUND number, mode, loop, lead
  CHECK \number
  sw zero, 0(s2)
  li t0, 1
  sw t0, 0(s3)
  mv a0, s4
  mv a1, a4
  li a3, \mode
  ld t0, 0(s1)
  addi s5, t0, \lead
  sd s5, 0(s0)

.if \mode == PRV_M
  csrsi mstatus, MSTATUS_MIE
  SPIN_\loop
  csrci mstatus, MSTATUS_MIE
.else
  la a7, 7f
  ENTER_MODE PRV_S, 8f
8:
  SPIN_\loop
  ecall
7:
.endif

  /* the timer handler ran once, inside the loop */
  la t2, 5b
  la t3, 6b
  addi a0, a0, 1
  CHECK \number + 1
  bne s4, a0, dgf_fail
  EXPECT_RANGE \number + 2, s7, t2, t3

  /* and within the bound after the compare time */
  sub t4, s6, s5
  li t5, BOUND
  EXPECT_RANGE \number + 3, t4, zero, t5

.if \mode == PRV_S
  addi a1, a1, 1
  CHECK \number + 4
  bne a4, a1, dgf_fail
  EXPECT_RANGE \number + 5, a5, t2, t3
  sub t4, a6, s5
  li t5, BOUND
  EXPECT_RANGE \number + 6, t4, zero, t5
.endif

  /* the flag is set, and the lock is released or taken again by the spin */
  CHECK \number + 7
  lw t4, 0(s2)
  EXPECT t4, 1
  lw t4, 0(s3)
.ifc \loop, LOCK
  EXPECT t4, 1
.else
  EXPECT t4, 0
.endif
.endm

  .text
  .globl main
main:
  la t0, spin_mhandler
  csrw mtvec, t0
  la t0, spin_shandler
  csrw stvec, t0
  li s0, DGF_MTIMECMP
  li s1, DGF_MTIME
  la s2, flag
  la s3, lock
  li t0, -1
  sd t0, 0(s0)
  li s4, 0
  li a4, 0
  li t0, MTIP | SSIP
  csrw mie, t0
  li t0, SSIP
  csrw mideleg, t0
  csrsi sstatus, MSTATUS_SIE

  /* machine mode */
  ROUND 100, PRV_M, AMOOR, 300
  ROUND 110, PRV_M, AMOOR, 371
  ROUND 120, PRV_M, LR, 300
  ROUND 130, PRV_M, LR, 371
  ROUND 140, PRV_M, LRSC, 300
  ROUND 150, PRV_M, LRSC, 371
  ROUND 160, PRV_M, LOCK, 300
  ROUND 170, PRV_M, LOCK, 371

  /* supervisor mode, released by SSIP */
  ROUND 200, PRV_S, AMOOR, 300
  ROUND 210, PRV_S, AMOOR, 371
  ROUND 220, PRV_S, LR, 300
  ROUND 230, PRV_S, LR, 371
  ROUND 240, PRV_S, LRSC, 300
  ROUND 250, PRV_S, LRSC, 371
  ROUND 260, PRV_S, LOCK, 300
  ROUND 270, PRV_S, LOCK, 371

  csrw mie, zero
  csrw mideleg, zero
  PASS

/*
 * Timer: record mtime and mepc, turn the timer off and release the spin, or
 * in S-mode raise SSIP for the S-mode handler. An ecall from S-mode resumes
 * at a7 in M-mode with interrupts disabled.
 */
  .align 2
spin_mhandler:
  csrr s8, mcause
  li s9, CAUSE_ECALL_S
  beq s8, s9, 3f
  li s9, (1 << 63) | IRQ_M_TIMER
  bne s8, s9, 9f
  ld s6, 0(s1)
  csrr s7, mepc
  li s9, -1
  sd s9, 0(s0)
  addi s4, s4, 1
  li s9, PRV_S
  beq a3, s9, 1f
  li s9, 1
  sw s9, 0(s2)
  sw zero, 0(s3)
  j 2f
1:
  csrsi mip, SSIP

  /* wait for MTIP to drop */
2:
  li s10, 10000
4:
  csrr s9, mip
  andi s9, s9, MTIP
  beqz s9, 5f
  addi s10, s10, -1
  bnez s10, 4b
  li s11, 901
  j dgf_fail
5:
  mret

3:
  csrw mepc, a7
  li s9, MSTATUS_MPP
  csrs mstatus, s9
  li s9, MSTATUS_MPIE
  csrc mstatus, s9
  mret

9:
  li s11, 900
  j dgf_fail

/* SSIP in S-mode: record mtime and sepc, clear SSIP and release the spin */
  .align 2
spin_shandler:
  csrr s8, scause
  li s9, (1 << 63) | IRQ_S_SOFT
  bne s8, s9, 9f
  ld a6, 0(s1)
  csrr a5, sepc
  csrci sip, SSIP
  addi a4, a4, 1
  li s9, 1
  sw s9, 0(s2)
  sw zero, 0(s3)
  sret
9:
  li s11, 902
  j dgf_fail

  .data
  .align 6
flag:
  .word 0
  .align 6
lock:
  .word 0
