/*
 * Runs on the core testbench only: it needs the ordering device, and Spike
 * reports a misaligned access where the core takes an access fault.
 */
#include "dgf_test.h"

/* a misaligned I/O access must fault before anything reaches the bus */
.macro IO_FAULT number, cause, offset, instruction
  CHECK \number
  li a0, DGF_ORDER_BASE + \offset
  EXPECT_TRAP 1f
2:
  \instruction
  FAIL
1:
  EXPECT_MCAUSE \cause
  EXPECT_MEPC 2b
.endm

  .text
  .globl main
main:
  li s0, DGF_ORDER_BASE
  li s1, 0x0123456789abcdef
  sd s1, 0(s0)
  sd s1, 8(s0)

  li a1, 0x55
  IO_FAULT 1, CAUSE_LOAD_ACCESS, 1, "ld a1, 0(a0)"
  EXPECT a1, 0x55
  IO_FAULT 2, CAUSE_LOAD_ACCESS, 6, "lw a1, 0(a0)"
  IO_FAULT 3, CAUSE_LOAD_ACCESS, 3, "lhu a1, 0(a0)"
  IO_FAULT 4, CAUSE_STORE_ACCESS, 4, "sd a1, 0(a0)"
  IO_FAULT 5, CAUSE_STORE_ACCESS, 10, "sw a1, 0(a0)"
  IO_FAULT 6, CAUSE_STORE_ACCESS, 7, "sh a1, 0(a0)"
  IO_FAULT 7, CAUSE_LOAD_ACCESS, 12, "fld fa0, 0(a0)"

  /* no byte of the faulting stores was written */
  CHECK 8
  ld t0, 0(s0)
  bne t0, s1, dgf_fail
  ld t0, 8(s0)
  bne t0, s1, dgf_fail

  /* the aligned forms work */
  CHECK 9
  li t0, 0x7788
  sh t0, 6(s0)
  lhu t1, 6(s0)
  bne t0, t1, dgf_fail
  PASS
