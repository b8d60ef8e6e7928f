// tb-args: +axi_error_permille=1000 +axi_error_lo=80020000 +axi_error_hi=80020040 +axi_error_limit=1 +axi_error_writes=0
/*
 * Runs on the core testbench only, because Spike has no bus errors.
 *
 * A fetch fault followed by a call, with the filter matching whole block
 * addresses. The first fill of the line at fault_line is answered with an
 * error, so the call into it takes an instruction access fault. The trap
 * resumes at straight code that fills the filter with two branch-free
 * blocks, and a routine 128 KiB above them, whose return lies in its
 * second block, is then called twice. The return must not be predicted
 * with the predictor arrays gated, which the bound fetch checker enforces.
 * The line must sit where the first line of this file puts the error
 * range.
 */
#include "dgf_test.h"

#define FAULT_LINE 0x80020000

  .text
  .globl main
main:
  CHECK 1
  la s2, fault_line
  li t0, FAULT_LINE
  bne s2, t0, dgf_fail
  la s3, callee
  la t0, after
  sub t0, s3, t0
  EXPECT t0, 0x20000

  /* the faulting fetch */
  CHECK 2
  EXPECT_TRAP after
  li a0, 0
  jalr ra, 0(s2)
  FAIL
resume:
  EXPECT a0, 16
  EXPECT_MCAUSE CAUSE_FETCH_ACCESS
  EXPECT_MEPC fault_line

  /* the call */
  CHECK 3
  li a0, 0
  jalr ra, 0(s3)
  jalr ra, 0(s3)
  EXPECT a0, 18

  /* the line again */
  CHECK 4
  li a0, 0
  jalr ra, 0(s2)
  EXPECT a0, 1
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  EXPECT t0, 1
  PASS

  .option push
  .option norvc
  .option norelax
  .section .text.fault, "ax", @progbits
  .balign 0x20000
fault_line:
  addi a0, a0, 1
  ret

  .section .text.after, "ax", @progbits
  .balign 0x20000
after:
  .rept 16
  addi a0, a0, 1
  .endr
  j resume

  .section .text.callee, "ax", @progbits
  .balign 0x20000
callee:
  .rept 9
  addi a0, a0, 1
  .endr
  ret
  .option pop
