// tb-args: +axi_error_permille=1000 +axi_error_lo=80010000 +axi_error_hi=80018000 +axi_error_limit=8 +axi_error_writes=0
/*
 * Runs on the core testbench only, because Spike has no bus errors.
 *
 * Eight failed load fills, one in each page of the error range, each with
 * older loads that forward from stores whose data waits on 0 to 7 chained
 * divides, so the data arrives at a different time around the failed fill
 * in each case. Younger loads forward behind the failing load and are
 * flushed by its fault. The pages are visited out of order, so that no
 * prefetch reaches a line of the range first and takes one of its eight
 * errors. Each failing load that is not flushed first takes one precise
 * access fault, the older loads return the stored bytes, no younger store
 * lands and mbuserr stays clear. The lines fill without error afterwards.
 *
 * A failing load that an older load's memory-ordering refetch flushes
 * drops the error and retries its fill when it runs again (the interface
 * chapter's table of failed transfers). A case whose failing load retires
 * with data therefore passes only if event 15 (mhpmcounter3) counted in
 * that case, and then the load must return the line's data and the
 * younger loads and store must complete as written.
 */
#include "dgf_test.h"

#define ERROR_PAGES  0x80010000
#define CASES        8
#define DIVIDEND     (0x3b9aca07 * 73)
#define DIVISOR      73
#define CSR_MBUSERR  0x7c0
#define EVENT_REFETCH 15

#define ERROR_VALUE(n) (0x0123456789abcdef + (n) * 0x0101010101010101)
#define CACHED(n)      (0x7766554433221100 ^ ((n) * 0x1111111111111111))
#define STORED(n)      (0x9e3779b97f4a7c15 * ((n) + 17))

/* failing address of case k: its page, line and dword */
#define ERROR_PAGE(k)   (((k) * 5) % CASES)
#define ERROR_OFFSET(k) (ERROR_PAGE(k) * 0x1000 + (((k) * (k) * 3 + 1) % 64) * 64 + (((k) * 5) % 8) * 8)

.macro FAILED_FILL case, divides
  CHECK (\case * 4 + 10)
  la s0, forward + \case * 64
  li s2, ERROR_PAGES + ERROR_OFFSET(\case)
  li a1, STORED(\case)
  li a2, STORED(\case + 32)
  mv t3, s5
  .rept \divides
  divu t3, s4, t3
  .endr
  add a1, a1, t3
  sub a1, a1, t3
  csrr s6, mhpmcounter3
  EXPECT_TRAP 1f

  sd a1, 0(s0)
  sh a2, 10(s0)
  ld a4, 0(s0)
  lw a5, 8(s0)
  add a6, a4, a5
2:
  ld a7, 0(s2)
  sd a2, 16(s0)
  ld t1, 16(s0)
  lhu t2, 10(s0)
  add t1, t1, a7

  /* no fault: only a load flushed by a refetch may retry its fill */
  CHECK (\case * 4 + 12)
  la t6, dgf_trap_area
  sd zero, DGF_TRAP_RESUME(t6)
  csrr t0, mhpmcounter3
  beq t0, s6, dgf_fail
  CHECK (\case * 4 + 13)
  EXPECT a7, ERROR_VALUE(ERROR_OFFSET(\case) / 8)
  EXPECT t1, STORED(\case + 32) + ERROR_VALUE(ERROR_OFFSET(\case) / 8)
  EXPECT t2, STORED(\case + 32) & 0xffff
  addi s7, s7, 1
  li s8, STORED(\case + 32)
  j 3f

1:
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  bne t0, s2, dgf_fail
  li s8, CACHED(\case * 8 + 2)
3:
  CHECK (\case * 4 + 11)
  .set word, (CACHED(\case * 8 + 1) & 0xffff) | ((STORED(\case + 32) & 0xffff) << 16)
  .set word, (word ^ 0x80000000) - 0x80000000
  EXPECT a4, STORED(\case)
  EXPECT a5, word
  EXPECT a6, STORED(\case) + word
  ld t0, 16(s0)
  bne t0, s8, dgf_fail
.endm

  .text
  .globl main
main:
  CHECK 1
  la t0, error_pages
  li t1, ERROR_PAGES
  bne t0, t1, dgf_fail
  li s4, DIVIDEND
  li s5, DIVISOR
  /* s7 counts the cases whose failing load retried its fill */
  li s7, 0
  li t0, EVENT_REFETCH
  csrw mhpmevent3, t0
  csrw mcountinhibit, zero

  la t0, forward
  .irp case, 0, 1, 2, 3, 4, 5, 6, 7
  ld zero, (\case * 64)(t0)
  .endr
  fence

  FAILED_FILL 0, 0
  FAILED_FILL 1, 1
  FAILED_FILL 2, 2
  FAILED_FILL 3, 3
  FAILED_FILL 4, 4
  FAILED_FILL 5, 5
  FAILED_FILL 6, 6
  FAILED_FILL 7, 7

  /* every failed line fills again, and nothing was recorded */
  CHECK 100
  .irp case, 0, 1, 2, 3, 4, 5, 6, 7
  li t0, ERROR_PAGES + ERROR_OFFSET(\case)
  ld t1, 0(t0)
  EXPECT t1, ERROR_VALUE(ERROR_OFFSET(\case) / 8)
  .endr
  csrr t0, CSR_MBUSERR
  EXPECT t0, 0
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  add t0, t0, s7
  EXPECT t0, CASES
  PASS

  .data
  .balign 64
forward:
  .set n, 0
  .rept CASES * 8
  .dword CACHED(n)
  .set n, n + 1
  .endr

  .section .rodata
  .balign 0x10000
error_pages:
  .set n, 0
  .rept CASES * 512
  .dword ERROR_VALUE(n)
  .set n, n + 1
  .endr
  /* a page between the error range and the data that the program warms */
  .zero 0x1000
