// tb-args: +axi_error_permille=1000 +axi_error_lo=240 +axi_error_hi=250 +axi_error_reads=0 +axi_error_b_delays=1:1:12:12:1:8
/*
 * Runs on the core testbench only, because Spike has neither bus errors nor
 * mbuserr.
 *
 * Two uncached stores fail back to back, at 0x240 and then 0x248, and their
 * errors sweep across a csrrw that swaps mbuserr with zero, as in
 * mbuserr_write_race. The first error is always the one kept, with OVERFLOW
 * for the second when both reach the same record. When the first was read
 * and the second came in the window or after the write, the second is
 * recorded afresh.
 */
#include "dgf_test.h"

#define CSR_MBUSERR      0x7c0
#define FIRST_ADDRESS    0x240
#define SECOND_ADDRESS   0x248
#define CHAIN_MAX        59
#define WAIT_LOOPS       150

#define FIRST_RECORD     0xa000000000000240
#define SECOND_RECORD    0xa000000000000248
#define OVERFLOW         0x0800000000000000

.macro ROUND links
  li s5, 2
1:
  sd s2, FIRST_ADDRESS(zero)
  sd s2, SECOND_ADDRESS(zero)
  .rept \links
  addi a5, a5, 1
  .endr
  csrrw a0, CSR_MBUSERR, zero

  li t0, WAIT_LOOPS
2:
  addi t0, t0, -1
  bnez t0, 2b
  csrrw a1, CSR_MBUSERR, zero

  jal check_round
  addi s3, s3, 1
  addi s5, s5, -1
  bnez s5, 1b
.endm

  .text
  .globl main
main:
  CHECK 1
  csrw mie, zero
  csrw CSR_MBUSERR, zero
  csrr t0, CSR_MBUSERR
  bnez t0, dgf_fail

  li s2, 0x0123456789abcdef
  li s3, 0
  li a5, 0

  .set links, 0
  .rept CHAIN_MAX + 1
  ROUND links
  .set links, links + 1
  .endr

  CHECK 2
  li t0, 2 * (CHAIN_MAX + 1)
  bne s3, t0, dgf_fail
  PASS

/*
 * 10 both read: nothing left. 11 neither read: both left. 12 first read
 * alone: the second recorded afresh. 13 any other first read.
 */
check_round:
  li t1, FIRST_RECORD | OVERFLOW
  bne a0, t1, 1f
  CHECK 10
  bnez a1, dgf_fail
  ret
1:
  bnez a0, 2f
  CHECK 11
  bne a1, t1, dgf_fail
  ret
2:
  CHECK 13
  li t1, FIRST_RECORD
  bne a0, t1, dgf_fail
  CHECK 12
  li t1, SECOND_RECORD
  bne a1, t1, dgf_fail
  ret
