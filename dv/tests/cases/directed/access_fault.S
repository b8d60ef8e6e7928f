#include "dgf_test.h"

#define ABOVE_PA   0x10000000000
#define IO_CODE    0x20000000

  .text
  .globl main
main:
  /* loads and stores at and above 2^40 */
  CHECK 1
  li a0, ABOVE_PA
  EXPECT_TRAP 1f
2:
  ld a1, 0(a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  bne t0, a0, dgf_fail

  CHECK 2
  li a0, ABOVE_PA + 0x1238
  EXPECT_TRAP 1f
2:
  sd a0, 0(a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_STORE_ACCESS
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  bne t0, a0, dgf_fail

  CHECK 3
  li a0, ABOVE_PA * 0x80 - 8
  EXPECT_TRAP 1f
2:
  lbu a1, 7(a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT_MEPC 2b
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  addi a0, a0, 7
  bne t0, a0, dgf_fail

  CHECK 4
  li a0, ABOVE_PA
  li a1, 5
  EXPECT_TRAP 1f
2:
  amoadd.d a2, a1, (a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_STORE_ACCESS
  EXPECT_MEPC 2b

  /* the faulting load left its destination alone */
  CHECK 5
  li a1, 0x5a5a
  li a0, ABOVE_PA + 0x40
  EXPECT_TRAP 1f
2:
  lw a1, 0(a0)
  FAIL
1:
  EXPECT a1, 0x5a5a

  /* fetch from an I/O address sends nothing and faults */
  CHECK 6
  li a0, IO_CODE
  EXPECT_TRAP 1f
  jalr ra, 0(a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_FETCH_ACCESS
  TRAP_FIELD t0, DGF_TRAP_MEPC
  bne t0, a0, dgf_fail
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  bne t0, a0, dgf_fail

  /* fetch at 2^40 */
  CHECK 7
  li a0, ABOVE_PA + 0x100
  EXPECT_TRAP 1f
  jr a0
  FAIL
1:
  EXPECT_MCAUSE CAUSE_FETCH_ACCESS
  TRAP_FIELD t0, DGF_TRAP_MEPC
  bne t0, a0, dgf_fail

  /* fetch from I/O in U-mode after mret */
  CHECK 8
  li a0, IO_CODE + 0x40
  EXPECT_TRAP 1f
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  csrw mepc, a0
  mret
1:
  EXPECT_MCAUSE CAUSE_FETCH_ACCESS
  TRAP_FIELD t0, DGF_TRAP_MEPC
  bne t0, a0, dgf_fail
  TRAP_FIELD t0, DGF_TRAP_MSTATUS
  srli t0, t0, 11
  andi t0, t0, 3
  EXPECT t0, PRV_U

  PASS
