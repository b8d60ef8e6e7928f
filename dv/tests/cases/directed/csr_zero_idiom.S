/*
 * csrrs and csrrc with rs1 != x0 attempt a write even when rs1 holds zero,
 * so on a read-only CSR they raise an illegal-instruction exception, and on
 * fflags they make FS Dirty. Here rs1 was zeroed by an idiom that rename may
 * map to the zero register.
 *
 * The trap handler resumes right after the CSR instruction, which is also
 * where execution goes on when no trap is taken, so each case checks the
 * trap count as well as mcause, mepc and mtval.
 */
#include "dgf_test.h"

#define FS_CLEAN         0x4000

/* the next trap resumes at the 1: after the CSR instruction */
.macro BEGIN_CASE number
  CHECK \number
  TRAP_FIELD s4, DGF_TRAP_MCOUNT
  EXPECT_TRAP 1f
.endm

/* exactly one trap since BEGIN_CASE, an illegal instruction at label with its encoding in mtval */
.macro EXPECT_ILLEGAL label
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  addi t0, t0, -1
  bne t0, s4, dgf_fail
  EXPECT_MCAUSE CAUSE_ILLEGAL
  EXPECT_MEPC \label
  la t0, \label
  lhu t1, 0(t0)
  lhu t2, 2(t0)
  slli t2, t2, 16
  or t1, t1, t2
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  bne t0, t1, dgf_fail
.endm

  .text
  .globl main
main:
  BEGIN_CASE 1
  li t1, 0
2:
  csrrs a0, cycle, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 2
  xor t2, t2, t2
2:
  csrrc a0, mhartid, t2
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 3
  li t1, 0
2:
  csrrc a0, instret, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 4
  li t1, 0
2:
  csrrs a0, mhartid, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 5
  li t1, 0
2:
  csrrc a0, time, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 6
  xor t4, t4, t4
2:
  csrrc a2, instret, t4
1:
  EXPECT_ILLEGAL 2b

  /* fflags written with its own value from Clean */
  CHECK 7
  li t0, MSTATUS_FS
  csrc mstatus, t0
  li t0, FS_CLEAN
  csrs mstatus, t0
  csrr t0, mstatus
  li t1, MSTATUS_FS
  and t0, t0, t1
  EXPECT t0, FS_CLEAN

  CHECK 8
  li t1, 0
  csrrs a3, fflags, t1
  csrr t0, mstatus
  li t1, MSTATUS_FS
  and t0, t0, t1
  EXPECT t0, MSTATUS_FS

  PASS
