// tb-args: +mem_slow_lo=80020000 +mem_slow_hi=800a0000 +mem_slow_latency=600
/*
 * Runs on the core testbench only: it needs the timer registers of the
 * device page and a slow memory range.
 *
 * The timer sweeps across an amoadd.d followed by addi instructions, two
 * cycles later each round, and then across an LR/SC. The handler records
 * mepc and the target at the trap.
 */
#include "dgf_test.h"

#define MTIP        (1 << IRQ_M_TIMER)
#define TIMER_CAUSE ((1 << 63) | IRQ_M_TIMER)
#define AMO_ROUNDS  80
#define SC_ROUNDS   96
#define SC_LEAD     40
#define PAGE_STEP   29

  .text
  .globl main
main:
  la t0, sweep_handler
  csrw mtvec, t0
  li s0, DGF_MTIMECMP
  li s1, DGF_MTIME
  li t0, -1
  sd t0, 0(s0)
  li t0, MTIP
  csrw mie, t0
  li s4, 0
  li s6, 1

  /* the targets must lie in the slow range of the first line */
  CHECK 1
  la a7, targets
  li t0, 0x80020000
  bne a7, t0, dgf_fail

/*
 * Each AMO targets a line of its own, never touched before, in a page of its
 * own and in scrambled order, so it misses to memory and no prefetch brings
 * it in. It stays in flight for at least the 600 cycles of the slow range,
 * far longer than the sweep, so the interrupt is always pending before the
 * AMO commits. mepc must then be the AMO (not yet written) or the next
 * instruction (written once), never further on.
 */
  li a5, 0
  li s5, 0
amo_round:
  slli a0, a5, 12
  add a0, a0, a7
  ld t0, 0(s1)
  add t0, t0, s5
  sd t0, 0(s0)
  ld t0, 0(s0)
  mv s7, s4
  li s2, 0
  li s3, -1
  csrsi mstatus, MSTATUS_MIE
amo_point:
  amoadd.d t2, s6, (a0)
amo_next:
  addi t3, zero, 1
  addi t4, zero, 2
  addi a1, zero, 3
  addi a2, zero, 4
  addi a3, zero, 5
  addi a4, zero, 6

  /* this round's interrupt must have come */
  CHECK 2
  li t1, 100000
1:
  bne s4, s7, 2f
  addi t1, t1, -1
  bnez t1, 1b
  FAIL
2:
  csrci mstatus, MSTATUS_MIE
  addi s7, s7, 1
  bne s4, s7, dgf_fail

  /* at the AMO and not written, or after it and written once */
  CHECK 3
  la t0, amo_point
  beq s2, t0, 3f
  la t0, amo_next
  bne s2, t0, dgf_fail
  CHECK 4
  EXPECT s3, 1
  j 4f
3:
  CHECK 5
  EXPECT s3, 0
4:

  /* exactly once in all */
  CHECK 6
  EXPECT t2, 0
  ld t0, 0(a0)
  EXPECT t0, 1

  addi a5, a5, PAGE_STEP
  andi a5, a5, 127
  addi s5, s5, 2
  li t0, 2 * AMO_ROUNDS
  bltu s5, t0, amo_round

/*
 * The SC completes within a few cycles of its LR, so the timer may land
 * anywhere in the round. The sweep starts SC_LEAD cycles out, past the
 * setup of the round. An interrupt between the LR and the SC must fail
 * the SC, and the word must hold at the trap exactly what mepc says has run.
 */
  la a0, word
  li s5, SC_LEAD
  li a6, 0
sc_round:
  ld t0, 0(s1)
  add t0, t0, s5
  sd t0, 0(s0)
  ld t0, 0(s0)
  mv s7, s4
  li s2, 0
  li s3, -1
  csrsi mstatus, MSTATUS_MIE

sc_retry:
  li s10, 0
lr_point:
  lr.d t1, (a0)
  addi t1, t1, 1
sc_point:
  sc.d t2, t1, (a0)
sc_next:
  addi t3, zero, 1
  addi t4, zero, 2
  addi a1, zero, 3
  addi a2, zero, 4
  addi a3, zero, 5
  addi a4, zero, 6
  beqz s10, 5f
  CHECK 7
  beqz t2, dgf_fail
  j sc_retry
5:
  bnez t2, sc_retry

  CHECK 8
  li t1, 100000
1:
  bne s4, s7, 2f
  addi t1, t1, -1
  bnez t1, 1b
  FAIL
2:
  csrci mstatus, MSTATUS_MIE
  addi s7, s7, 1
  bne s4, s7, dgf_fail

  /* the word at the trap: a6 up to the SC, a6 + 1 after it */
  CHECK 9
  la t0, sc_next
  mv t1, a6
  bltu s2, t0, 6f
  addi t1, t1, 1
6:
  bne s3, t1, dgf_fail

  CHECK 10
  addi a6, a6, 1
  ld t0, 0(a0)
  bne t0, a6, dgf_fail

  addi s5, s5, 1
  li t0, SC_LEAD + SC_ROUNDS
  bltu s5, t0, sc_round

  csrw mie, zero
  PASS

/*
 * Record mepc in s2 and the target in s3, flag an interrupt between the LR
 * and the SC in s10, turn the timer off and return once MTIP has dropped.
 */
  .align 2
sweep_handler:
  csrr s8, mcause
  li s9, TIMER_CAUSE
  bne s8, s9, 9f
  csrr s2, mepc
  ld s3, 0(a0)
  la s9, lr_point
  bleu s2, s9, 1f
  la s9, sc_point
  bgtu s2, s9, 1f
  li s10, 1
1:
  li s9, -1
  sd s9, 0(s0)
  addi s4, s4, 1
  li s8, 10000
2:
  csrr s9, mip
  andi s9, s9, MTIP
  beqz s9, 3f
  addi s8, s8, -1
  bnez s8, 2b
  li s11, 101
  j dgf_fail
9:
  li s11, 100
  j dgf_fail
3:
  mret

  .data
  .align 6
word:
  .dword 0

  .section .data.targets, "aw", @progbits
  .balign 65536
targets:
  .zero 128 * 4096
