/*
 * Every way of zeroing a register that rename may treat as a zero idiom or
 * a move of x0, right before a csrrs or csrrc that names it as rs1. The
 * write is attempted whatever the register holds, so a read-only CSR traps,
 * fflags, frm and fcsr make FS Dirty, and mip and sip keep their bits. The
 * immediate forms write only with a nonzero uimm. The S-mode and U-mode
 * cases are decided by privilege or by the counter enables.
 *
 * Compressed forms are written out, and everything else is assembled
 * without RVC, so each idiom has the width its case names.
 */
#include "dgf_test.h"

#define FS_CLEAN         0x4000
#define MIP_SSIP         0x2
#define MIP_STIP         0x20
#define COUNTER_CY       0x1
#define COUNTER_IR       0x4

/* the next trap resumes at the 1: after the case */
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

/* no trap since BEGIN_CASE */
.macro EXPECT_NO_TRAP
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  bne t0, s4, dgf_fail
.endm

/* exactly one trap since BEGIN_CASE, the ecall at label */
.macro EXPECT_ECALL cause, label
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  addi t0, t0, -1
  bne t0, s4, dgf_fail
  EXPECT_MCAUSE \cause
  EXPECT_MEPC \label
.endm

.macro FS_MAKE_CLEAN
  li t0, MSTATUS_FS
  csrc mstatus, t0
  li t0, FS_CLEAN
  csrs mstatus, t0
.endm

.macro EXPECT_FS value
  csrr t0, mstatus
  li t1, MSTATUS_FS
  and t0, t0, t1
  EXPECT t0, \value
.endm

  .option norvc
  .text
  .globl main
main:
  li t0, COUNTER_CY | COUNTER_IR
  csrw mcounteren, t0
  csrw scounteren, t0

  /* read-only CSRs, one zeroing form each */
  BEGIN_CASE 1
  addi t1, zero, 0
2:
  csrrs a0, cycle, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 2
  li a1, 7
  .option push
  .option rvc
  c.li a1, 0
  .option pop
2:
  csrrc a0, instret, a1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 3
  add t1, zero, zero
2:
  csrrs a0, mhartid, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 4
  li a3, 9
  addi a2, zero, 0
  .option push
  .option rvc
  c.mv a3, a2
  .option pop
2:
  csrrc a0, mvendorid, a3
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 5
  li t2, 0x5a5a
  xor t1, t2, t2
2:
  csrrs a0, marchid, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 6
  li t2, -3
  sub t1, t2, t2
2:
  csrrc a0, mimpid, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 7
  li t2, 0x33
  and t1, t2, zero
2:
  csrrs a0, cycle, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 8
  li t1, 12
  or t1, zero, zero
2:
  csrrc a0, time, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 9
  li t2, 0xff
  andi t1, t2, 0
2:
  csrrs a0, hpmcounter3, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 10
  li a4, 0x1f
  .option push
  .option rvc
  c.andi a4, 0
  .option pop
2:
  csrrc a0, mconfigptr, a4
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 11
  li a4, 0x77
  .option push
  .option rvc
  c.sub a4, a4
  .option pop
2:
  csrrs a0, mhartid, a4
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 12
  li a5, 0x88
  .option push
  .option rvc
  c.xor a5, a5
  .option pop
2:
  csrrc a0, cycle, a5
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 13
  li t2, 0x123
  subw t1, t2, t2
2:
  csrrs a0, instret, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 14
  li t1, 5
  addiw t1, zero, 0
2:
  csrrc a0, mhartid, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 15
  li t1, 5
  sltiu t1, zero, 0
2:
  csrrs a0, mvendorid, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 16
  li t1, 5
  add.uw t1, zero, zero
2:
  csrrc a0, marchid, t1
1:
  EXPECT_ILLEGAL 2b

  /* fusable pairs whose result is zero */
  BEGIN_CASE 17
  li t1, 5
  lui t1, 0
  addi t1, t1, 0
2:
  csrrs a0, cycle, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 18
  addi t2, zero, 0
  addi t3, zero, 0
  slli t1, t2, 3
  add t1, t1, t3
2:
  csrrc a0, instret, t1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 19
  addi t2, zero, 0
  sh2add t1, t2, zero
2:
  csrrs a0, mhartid, t1
1:
  EXPECT_ILLEGAL 2b

  /* the FP CSRs hold their values and FS becomes Dirty */
  li t0, 3
  csrw frm, t0
  li t0, 0x11
  csrw fflags, t0

  CHECK 20
  FS_MAKE_CLEAN
  EXPECT_FS FS_CLEAN
  .option push
  .option rvc
  c.li a1, 0
  .option pop
  csrrs a0, fflags, a1
  EXPECT_FS MSTATUS_FS
  EXPECT a0, 0x11
  csrr a0, fflags
  EXPECT a0, 0x11

  CHECK 21
  FS_MAKE_CLEAN
  li t2, 6
  xor t1, t2, t2
  csrrc a0, frm, t1
  EXPECT_FS MSTATUS_FS
  EXPECT a0, 3
  csrr a0, frm
  EXPECT a0, 3

  CHECK 22
  FS_MAKE_CLEAN
  li t2, 6
  sub t1, t2, t2
  csrrs a0, fcsr, t1
  EXPECT_FS MSTATUS_FS
  EXPECT a0, 0x71

  CHECK 23
  FS_MAKE_CLEAN
  li t2, 6
  and t1, t2, zero
  csrrc a0, fcsr, t1
  EXPECT_FS MSTATUS_FS
  csrr a0, fcsr
  EXPECT a0, 0x71

  CHECK 24
  FS_MAKE_CLEAN
  li t2, 9
  andi t1, t2, 0
  csrrc a0, fflags, t1
  EXPECT_FS MSTATUS_FS

  CHECK 25
  FS_MAKE_CLEAN
  lui t1, 0
  addi t1, t1, 0
  csrrs a0, frm, t1
  EXPECT_FS MSTATUS_FS

  CHECK 26
  FS_MAKE_CLEAN
  li a4, 0x1f
  .option push
  .option rvc
  c.andi a4, 0
  .option pop
  csrrs a0, fcsr, a4
  EXPECT_FS MSTATUS_FS

  /* immediate and x0 forms that write nothing leave FS Clean */
  CHECK 27
  FS_MAKE_CLEAN
  csrrsi a0, fflags, 0
  csrrci a1, frm, 0
  csrrsi a2, fcsr, 0
  csrrci a3, fcsr, 0
  csrrs a4, fflags, zero
  csrrc a5, frm, zero
  EXPECT_FS FS_CLEAN
  EXPECT a0, 0x11
  EXPECT a1, 3
  EXPECT a2, 0x71
  EXPECT a3, 0x71
  EXPECT a4, 0x11
  EXPECT a5, 3

  CHECK 28
  csrrsi a0, fflags, 0x2
  EXPECT_FS MSTATUS_FS
  EXPECT a0, 0x11
  csrr a0, fflags
  EXPECT a0, 0x13

  /* immediate forms on read-only CSRs */
  BEGIN_CASE 30
  csrrsi a0, cycle, 0
  csrrci a0, mhartid, 0
  csrrsi a0, instret, 0
  csrrci a0, mimpid, 0
  csrrs a0, cycle, zero
1:
  EXPECT_NO_TRAP

  BEGIN_CASE 31
2:
  csrrsi a0, instret, 1
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 32
2:
  csrrci a0, mhartid, 31
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 33
2:
  csrrsi a0, cycle, 16
1:
  EXPECT_ILLEGAL 2b

  /* pending bits survive a write of their own value */
  BEGIN_CASE 34
  li t0, MIP_SSIP | MIP_STIP
  csrs mip, t0
  .option push
  .option rvc
  c.li a1, 0
  .option pop
  csrrs a0, mip, a1
  li t2, 4
  xor t1, t2, t2
  csrrc a2, sip, t1
  sub t1, t2, t2
  csrrs a3, sip, t1
  and t1, t2, zero
  csrrc a4, mip, t1
  csrr a5, mip
  li t0, MIP_SSIP | MIP_STIP
  csrc mip, t0
1:
  EXPECT_NO_TRAP
  andi a0, a0, MIP_SSIP | MIP_STIP
  EXPECT a0, MIP_SSIP | MIP_STIP
  andi a5, a5, MIP_SSIP | MIP_STIP
  EXPECT a5, MIP_SSIP | MIP_STIP

  /* S-mode */
  BEGIN_CASE 40
  ENTER_MODE PRV_S, 3f
3:
  .option push
  .option rvc
  c.li a1, 0
  .option pop
2:
  csrrs a0, cycle, a1
  ecall
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 41
  ENTER_MODE PRV_S, 3f
3:
  csrrs a0, cycle, zero
  csrrsi a0, instret, 0
2:
  ecall
1:
  EXPECT_ECALL CAUSE_ECALL_S, 2b

  BEGIN_CASE 42
  li t0, COUNTER_IR
  csrw mcounteren, t0
  ENTER_MODE PRV_S, 3f
3:
2:
  csrrsi a0, cycle, 0
  ecall
1:
  EXPECT_ILLEGAL 2b
  li t0, COUNTER_CY | COUNTER_IR
  csrw mcounteren, t0

  BEGIN_CASE 43
  ENTER_MODE PRV_S, 3f
3:
  li t2, 0x40
  xor t1, t2, t2
2:
  csrrc a0, mhartid, t1
  ecall
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 44
  ENTER_MODE PRV_S, 3f
3:
  li t2, 0x40
  sub t1, t2, t2
2:
  csrrs a0, mip, t1
  ecall
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 45
  li t0, MIP_SSIP
  csrs mip, t0
  ENTER_MODE PRV_S, 3f
3:
  li t2, 0x40
  and t1, t2, zero
  csrrs a0, sip, t1
  andi t1, t2, 0
  csrrc a1, sip, t1
  csrr a2, sip
2:
  ecall
1:
  EXPECT_ECALL CAUSE_ECALL_S, 2b
  li t0, MIP_SSIP
  csrc mip, t0

  BEGIN_CASE 46
  FS_MAKE_CLEAN
  ENTER_MODE PRV_S, 3f
3:
  li t2, 0x40
  xor t1, t2, t2
  csrrc a0, fflags, t1
2:
  ecall
1:
  EXPECT_ECALL CAUSE_ECALL_S, 2b
  EXPECT_FS MSTATUS_FS

  BEGIN_CASE 47
  FS_MAKE_CLEAN
  ENTER_MODE PRV_S, 3f
3:
  csrrsi a0, fcsr, 0
  csrrci a0, frm, 0
  csrrs a0, fflags, zero
2:
  ecall
1:
  EXPECT_ECALL CAUSE_ECALL_S, 2b
  EXPECT_FS FS_CLEAN

  /* U-mode */
  BEGIN_CASE 50
  ENTER_MODE PRV_U, 3f
3:
  .option push
  .option rvc
  c.li a1, 0
  .option pop
2:
  csrrc a0, cycle, a1
  ecall
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 51
  ENTER_MODE PRV_U, 3f
3:
  csrrsi a0, cycle, 0
  csrrc a0, instret, zero
2:
  ecall
1:
  EXPECT_ECALL CAUSE_ECALL_U, 2b

  BEGIN_CASE 52
  li t0, COUNTER_IR
  csrw scounteren, t0
  ENTER_MODE PRV_U, 3f
3:
2:
  csrrs a0, cycle, zero
  ecall
1:
  EXPECT_ILLEGAL 2b
  li t0, COUNTER_CY | COUNTER_IR
  csrw scounteren, t0

  BEGIN_CASE 53
  ENTER_MODE PRV_U, 3f
3:
  li t2, 0x40
  and t1, t2, zero
2:
  csrrs a0, sip, t1
  ecall
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 54
  ENTER_MODE PRV_U, 3f
3:
  lui t1, 0
  addi t1, t1, 0
2:
  csrrs a0, instret, t1
  ecall
1:
  EXPECT_ILLEGAL 2b

  BEGIN_CASE 55
  FS_MAKE_CLEAN
  ENTER_MODE PRV_U, 3f
3:
  li t2, 0x40
  andi t1, t2, 0
  csrrc a0, frm, t1
2:
  ecall
1:
  EXPECT_ECALL CAUSE_ECALL_U, 2b
  EXPECT_FS MSTATUS_FS

  BEGIN_CASE 56
  FS_MAKE_CLEAN
  ENTER_MODE PRV_U, 3f
3:
  csrrsi a0, fflags, 0
  csrrci a0, fcsr, 0
2:
  ecall
1:
  EXPECT_ECALL CAUSE_ECALL_U, 2b
  EXPECT_FS FS_CLEAN

  PASS
