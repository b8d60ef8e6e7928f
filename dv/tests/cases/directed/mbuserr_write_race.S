// tb-args: +axi_error_permille=1000 +axi_error_lo=240 +axi_error_hi=248 +axi_error_reads=0 +axi_error_b_delays=1:12
/*
 * Runs on the core testbench only, because Spike has neither bus errors nor
 * mbuserr.
 *
 * csrrw swaps mbuserr atomically, so an uncached store error that reaches
 * the register while a csrrw writes it must show either in the value the
 * csrrw reads or in the register after its write. Each round stores to
 * 0x240, which the memory model fails, runs a chain of dependent adds, then
 * swaps mbuserr to zero twice, the second time long after the error has
 * arrived. Exactly one of the two reads must hold the record. The chain
 * grows by one every two rounds, and the memory model answers the failed
 * write 1 cycle after its data beat in even rounds and 12 cycles after it
 * in odd rounds, so the arrival sweeps across the first csrrw.
 */
#include "dgf_test.h"

#define CSR_MBUSERR      0x7c0
#define ERROR_ADDRESS    0x240
#define CHAIN_MAX        59
#define WAIT_LOOPS       150

/* VALID, kind 2 (uncached store) and the store's address, OVERFLOW clear */
#define RECORD           0xa000000000000240

.macro ROUND links
  li s5, 2
1:
  sd s2, ERROR_ADDRESS(zero)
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

  CHECK 6
  li t0, 2 * (CHAIN_MAX + 1)
  bne s3, t0, dgf_fail
  PASS

/* check 2 lost, 3 recorded twice, 4 wrong record, 5 stray bits in the empty read */
check_round:
  li t1, RECORD
  bltz a0, 1f
  CHECK 2
  bgez a1, dgf_fail
  CHECK 5
  bnez a0, dgf_fail
  CHECK 4
  bne a1, t1, dgf_fail
  ret
1:
  CHECK 3
  bltz a1, dgf_fail
  CHECK 5
  bnez a1, dgf_fail
  CHECK 4
  bne a0, t1, dgf_fail
  ret
